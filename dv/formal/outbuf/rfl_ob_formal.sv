// =============================================================================
// rfl_ob_formal.sv : output-buffer property wrapper and trackers
// =============================================================================

module rfl_ob_formal
  import rfl_pkg::*;
#(
    parameter int unsigned       Lanes        = 4,
    parameter int unsigned       SectorBits   = 16,
    parameter int unsigned       LengthMin    = 2,
    parameter int unsigned       QueueDepth   = 2,
    parameter int unsigned       SectorsMax   = 6,
    parameter int unsigned       ReadsWaiting = 4,
    parameter int unsigned       IdleMax      = 2,
    parameter logic        [3:0] Trackers     = 4'hf
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       ob_valid_i,
    input  rfl_ob_ctl_t                                                ob_ctl_i,
    input  logic        [                     Lanes-1:0][LlrWidth-1:0] ob_data_i,
    input  logic                                                       tready_i,
    input  logic                                                       pick_beat_i,
    input  logic                                                       pick_sector_i,
    input  logic                                                       pick_end_i,
    output logic                                                       open_o,
    output logic        [$clog2(SectorBits/Lanes+1)-1:0]               written_o,
    output logic        [$clog2(SectorBits/Lanes+1)-1:0]               last_len_o,
    output logic                                                       have_len_o,
    output logic        [      $clog2(SectorsMax+1)-1:0]               outstanding_o,
    output logic                                                       read_open_o,
    output logic        [    $clog2(ReadsWaiting+1)-1:0]               ends_o
);

  // ===========================================================================
  // Build
  // ===========================================================================

  localparam rfl_cfg_t Cfg = '{
      lanes: Lanes,
      fir_taps: RflCfgDefault.fir_taps,
      sova_depth: RflCfgDefault.sova_depth,
      sova_block: RflCfgDefault.sova_block,
      sova_warmup: RflCfgDefault.sova_warmup,
      sector_bits_max: SectorBits,
      desc_depth: RflCfgDefault.desc_depth,
      inflight_depth: RflCfgDefault.inflight_depth,
      sector_queue_depth: QueueDepth,
      reads_waiting: ReadsWaiting
  };

  localparam int unsigned SectorBeatsMax = SectorBits / Lanes;
  localparam int unsigned LenWidth = $clog2(SectorBeatsMax + 1);
  localparam int unsigned SectorCntWidth = $clog2(SectorsMax + 1);
  localparam int unsigned EndDepth = ReadsWaiting;
  localparam int unsigned EndCntWidth = $clog2(ReadsWaiting + 1);
  localparam int unsigned IdleWidth = $clog2(IdleMax + 1);

  typedef logic [Lanes-1:0][LlrWidth-1:0] beat_t;

  typedef struct packed {
    logic                  tvalid;
    beat_t                 tdata;
    logic                  tlast;
    logic [TuserWidth-1:0] tuser;
  } axis_req_t;

  typedef struct packed {logic tready;} axis_rsp_t;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  axis_req_t        axis_req;
  axis_rsp_t        axis_rsp;
  logic             read_end;
  logic             read_end_aborted;
  logic             overflow;
  rfl_sector_stat_t stat;

  assign axis_rsp.tready = tready_i;

  rfl_outbuf #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_outbuf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ob_valid_i        (ob_valid_i),
      .ob_ctl_i          (ob_ctl_i),
      .ob_data_i         (ob_data_i),
      .axis_req_o        (axis_req),
      .axis_rsp_i        (axis_rsp),
      .read_end_o        (read_end),
      .read_end_aborted_o(read_end_aborted),
      .overflow_o        (overflow),
      .stat_o            (stat)
  );

  // ===========================================================================
  // Framer operation and port events
  // ===========================================================================

  logic                           open_q;
  logic      [      LenWidth-1:0] written_q;
  logic      [      LenWidth-1:0] last_len_q;
  logic                           have_len_q;
  logic                           refusing_q;
  logic      [SectorCntWidth-1:0] outstanding_q;
  logic      [      LenWidth-1:0] port_beat_q;
  logic      [   EndCntWidth-1:0] ends_q;
  logic      [   EndCntWidth-1:0] aborted_q;
  logic                           read_open_q;
  logic                           first_refused_q;
  logic                           overflow_due_q;
  logic                           stall_q;
  axis_req_t                      prev_req_q;
  logic      [     IdleWidth-1:0] idle_q;
  logic                           closed_waiting;

  logic                           op_beat;
  logic                           op_sos;
  logic                           op_more;
  logic                           op_close;
  logic                           op_end;
  logic                           op_eos;
  logic                           end_write;
  logic                           read_start;
  logic      [      LenWidth-1:0] new_len;
  logic                           accept;
  logic                           refuse;
  logic                           refuse_first;
  logic                           handshake;
  logic                           tlast_handshake;

  assign op_beat         = ob_valid_i && (ob_ctl_i.kind == ObBeat);
  assign op_sos          = op_beat && ob_ctl_i.sos;
  assign op_more         = op_beat && !ob_ctl_i.sos;
  assign op_close        = ob_valid_i && (ob_ctl_i.kind == ObClose);
  assign op_end          = ob_valid_i && (ob_ctl_i.kind == ObEnd);
  assign op_eos          = (op_beat && ob_ctl_i.eos) || op_close;
  assign end_write       = op_end || (op_eos && ob_ctl_i.read_end);
  assign new_len         = ob_ctl_i.len_beats[LenWidth-1:0];
  assign read_start      = ob_valid_i && !read_open_q;

  // Admission is taken from the design. The trackers check what follows from it.
  assign accept          = u_outbuf.beat_accept;
  assign refuse          = op_beat && !accept;
  assign refuse_first    = refuse && (op_sos || !refusing_q);

  assign handshake       = axis_req.tvalid && tready_i;
  assign tlast_handshake = handshake && axis_req.tlast;

  // ===========================================================================
  // Framer and port state
  // ===========================================================================

  // Sectors on the port that are closed and still to leave
  assign closed_waiting  = outstanding_q > SectorCntWidth'(open_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= 1'b0;
      written_q       <= '0;
      last_len_q      <= '0;
      have_len_q      <= 1'b0;
      refusing_q      <= 1'b0;
      outstanding_q   <= '0;
      port_beat_q     <= '0;
      ends_q          <= '0;
      aborted_q       <= '0;
      read_open_q     <= 1'b0;
      first_refused_q <= 1'b0;
      overflow_due_q  <= 1'b0;
      stall_q         <= 1'b0;
      prev_req_q      <= '0;
      idle_q          <= '0;
    end else begin
      if (op_sos) begin
        open_q     <= !ob_ctl_i.eos;
        written_q  <= LenWidth'(1);
        last_len_q <= new_len;
        have_len_q <= 1'b1;
        refusing_q <= !accept && !ob_ctl_i.eos;
      end else if (op_more) begin
        open_q     <= !ob_ctl_i.eos;
        written_q  <= written_q + 1'b1;
        refusing_q <= (refusing_q || !accept) && !ob_ctl_i.eos;
      end else if (op_close) begin
        open_q     <= 1'b0;
        refusing_q <= 1'b0;
      end

      outstanding_q <= outstanding_q + SectorCntWidth'(op_sos) - SectorCntWidth'(tlast_handshake);
      if (handshake) begin
        port_beat_q <= axis_req.tlast ? '0 : port_beat_q + 1'b1;
      end
      ends_q <= ends_q + EndCntWidth'(end_write) - EndCntWidth'(read_end);
      aborted_q <= aborted_q + EndCntWidth'(end_write && ob_ctl_i.aborted) -
          EndCntWidth'(read_end_aborted);

      // A read runs from its first operation to its end
      if (ob_valid_i) begin
        read_open_q <= !end_write;
      end
      if (op_sos) begin
        first_refused_q <= !accept;
      end
      overflow_due_q <= refuse_first;
      stall_q <= axis_req.tvalid && !tready_i;
      prev_req_q <= axis_req;

      // A tlast waits while older read ends are reported one per clock, so
      // a clock that reports an end does not count as idle
      if (closed_waiting && !axis_req.tvalid) begin
        if ((idle_q != IdleWidth'(IdleMax)) && !read_end) begin
          idle_q <= idle_q + 1'b1;
        end
      end else begin
        idle_q <= '0;
      end
    end
  end

  // Statistics and read ends leave one clock after the tlast handshake
  logic             tlast_handshake_q;
  rfl_sector_stat_t stat_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlast_handshake_q <= 1'b0;
      stat_due_q        <= '0;
    end else begin
      tlast_handshake_q <= tlast_handshake;
      stat_due_q <= {
        tlast_handshake,
        tlast_handshake && axis_req.tuser[TuserOverflow],
        tlast_handshake && axis_req.tuser[TuserTrunc]
      };
    end
  end

  assign open_o        = open_q;
  assign written_o     = written_q;
  assign last_len_o    = last_len_q;
  assign have_len_o    = have_len_q;
  assign outstanding_o = outstanding_q;
  assign read_open_o   = read_open_q;
  assign ends_o        = ends_q;

  // ===========================================================================
  // Beat tracker
  // ===========================================================================

  logic                       beat_arm;
  logic  [      LenWidth-1:0] beat_pos;
  logic  [SectorCntWidth-1:0] beat_ahead;
  logic                       beat_passed;
  logic                       beat_armed_q;
  beat_t                      beat_data_q;
  logic                       beat_accepted_q;
  logic  [      LenWidth-1:0] beat_pos_q;
  logic  [SectorCntWidth-1:0] beat_ahead_q;
  logic                       beat_in_sector;
  logic                       beat_hit;
  logic                       beat_missed;

  // The position of a refused beat can leave as a zero beat before the beat
  // itself is written, so a beat found already passed is retired at once.
  assign beat_arm = op_beat && pick_beat_i && !beat_armed_q;
  assign beat_pos = op_sos ? '0 : written_q;
  assign beat_ahead = outstanding_q - SectorCntWidth'(!op_sos);
  assign beat_passed    = (beat_ahead == '0) &&
      ((port_beat_q > beat_pos) || (handshake && (port_beat_q == beat_pos)));

  assign beat_in_sector = beat_armed_q && (beat_ahead_q == '0) && handshake;
  assign beat_hit = beat_in_sector && (port_beat_q == beat_pos_q);
  assign beat_missed    = beat_in_sector && ((port_beat_q > beat_pos_q) || axis_req.tlast) &&
      !beat_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_armed_q    <= 1'b0;
      beat_accepted_q <= 1'b0;
      beat_pos_q      <= '0;
      beat_ahead_q    <= '0;
    end else if (beat_arm) begin
      beat_armed_q    <= !beat_passed;
      beat_accepted_q <= accept;
      beat_pos_q      <= beat_pos;
      beat_ahead_q    <= beat_ahead - SectorCntWidth'(tlast_handshake);
    end else if (beat_armed_q) begin
      if (beat_hit) begin
        beat_armed_q <= 1'b0;
      end
      if (tlast_handshake && (beat_ahead_q != '0)) begin
        beat_ahead_q <= beat_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_arm) begin
      beat_data_q <= ob_data_i;
    end
  end

  // ===========================================================================
  // Sector tracker
  // ===========================================================================

  logic                      sector_arm;
  logic                      sector_armed_q;
  logic [      LenWidth-1:0] sector_len_q;
  logic [SectorCntWidth-1:0] sector_ahead_q;
  logic [      LenWidth-1:0] sector_written_q;
  logic                      sector_closed_q;
  logic                      sector_refused_q;
  logic                      sector_first_q;
  logic                      sector_ta_q;
  logic                      sector_trunc_q;
  logic                      sector_spill_q;
  logic                      sector_writing;
  logic                      sector_on_port;
  logic                      sector_last;

  assign sector_arm     = op_sos && pick_sector_i && !sector_armed_q;
  assign sector_writing = sector_armed_q && !sector_closed_q;
  assign sector_on_port = sector_armed_q && (sector_ahead_q == '0) && handshake;
  assign sector_last    = port_beat_q == (sector_len_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sector_armed_q   <= 1'b0;
      sector_len_q     <= '0;
      sector_ahead_q   <= '0;
      sector_written_q <= '0;
      sector_closed_q  <= 1'b0;
      sector_refused_q <= 1'b0;
      sector_first_q   <= 1'b0;
      sector_ta_q      <= 1'b0;
      sector_trunc_q   <= 1'b0;
      sector_spill_q   <= 1'b0;
    end else if (sector_arm) begin
      sector_armed_q   <= 1'b1;
      sector_len_q     <= new_len;
      sector_ahead_q   <= outstanding_q - SectorCntWidth'(tlast_handshake);
      sector_written_q <= LenWidth'(1);
      sector_closed_q  <= ob_ctl_i.eos;
      sector_refused_q <= !accept;
      sector_first_q   <= accept;
      sector_ta_q      <= ob_ctl_i.eos && ob_ctl_i.ta && accept;
      sector_trunc_q   <= 1'b0;
      sector_spill_q   <= u_outbuf.empty_alloc && u_outbuf.queue_full;
    end else if (sector_armed_q) begin
      if (sector_writing && op_more) begin
        sector_written_q <= sector_written_q + 1'b1;
        sector_refused_q <= sector_refused_q || !accept;
      end
      if (sector_writing && op_eos) begin
        sector_closed_q <= 1'b1;
        sector_ta_q     <= ob_ctl_i.ta && sector_first_q;
        sector_trunc_q  <= op_close && ob_ctl_i.trunc;
      end
      if (sector_on_port && axis_req.tlast) begin
        sector_armed_q <= 1'b0;
      end
      if (tlast_handshake && (sector_ahead_q != '0)) begin
        sector_ahead_q <= sector_ahead_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read-end tracker
  // ===========================================================================

  localparam int unsigned EndIdxWidth = $clog2(EndDepth);

  logic                      end_arm;
  logic                      end_armed_q;
  logic                      end_closing_q;
  logic                      end_aborted_q;
  logic [SectorCntWidth-1:0] end_sectors_q;
  logic [   EndCntWidth-1:0] end_ahead_q;
  logic                      end_turn;
  logic                      end_due;
  logic                      end_report;

  assign end_arm = end_write && pick_end_i && !end_armed_q;
  assign end_turn = end_armed_q && (end_ahead_q == '0);
  assign end_due = end_turn && (end_sectors_q == '0);
  assign end_report = end_turn && read_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_armed_q   <= 1'b0;
      end_closing_q <= 1'b0;
      end_aborted_q <= 1'b0;
      end_sectors_q <= '0;
      end_ahead_q   <= '0;
    end else if (end_arm) begin
      end_armed_q   <= 1'b1;
      end_closing_q <= !op_end;
      end_aborted_q <= ob_ctl_i.aborted;
      end_sectors_q <= outstanding_q + SectorCntWidth'(op_sos) - SectorCntWidth'(tlast_handshake);
      end_ahead_q   <= ends_q - EndCntWidth'(read_end);
    end else if (end_armed_q) begin
      if (end_report) begin
        end_armed_q <= 1'b0;
      end
      if (tlast_handshake && (end_sectors_q != '0)) begin
        end_sectors_q <= end_sectors_q - 1'b1;
      end
      if (read_end && (end_ahead_q != '0)) begin
        end_ahead_q <= end_ahead_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read ends held by the design
  // ===========================================================================

  logic [EndCntWidth-1:0] ends_held;
  logic [EndCntWidth-1:0] aborted_held;
  logic [EndIdxWidth-1:0] held_offset;

  always_comb begin
    ends_held    = EndCntWidth'(u_outbuf.end_count_q);
    aborted_held = '0;
    for (int unsigned i = 0; i < EndDepth; i++) begin
      held_offset = EndIdxWidth'(i) - u_outbuf.end_head_q;
      if (i < u_outbuf.end_head_q) begin
        held_offset = held_offset + EndIdxWidth'(EndDepth);
      end
      if ({1'b0, held_offset} < u_outbuf.end_count_q) begin
        aborted_held = aborted_held + EndCntWidth'(u_outbuf.end_aborted_q[i]);
      end
    end
  end

  // ===========================================================================
  // Framer and port assumptions
  // ===========================================================================

`ifdef FORMAL
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    reset_first_cycle : assume (rst_ni == !first_cycle_q);
  end

  // Only the tracked beat carries data, every other beat is zero. The buffer
  // moves data without looking at it, so a beat lost, repeated or reordered
  // still puts a zero beat where a tracked beat is expected.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      framer_data_marked : assume (!op_beat || beat_arm || (ob_data_i == '0));
    end
  end

  // Reachability of the cases the properties are about
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      reach_ram_word : cover (u_outbuf.u_data.ram_write && beat_armed_q);
      reach_full_refusal : cover (op_beat && u_outbuf.buffer_full);
      reach_queue_refusal : cover (op_sos && refuse);
      reach_run_join : cover (u_outbuf.run_join);
      reach_stored_hit : cover (beat_hit && beat_accepted_q && (beat_data_q != '0));
      reach_refused_hit : cover (beat_hit && !beat_accepted_q);
      reach_padded_tlast : cover (sector_on_port && axis_req.tlast && sector_refused_q);
      reach_trunc_tlast : cover (sector_on_port && axis_req.tlast && sector_trunc_q);
      reach_ta_tlast : cover (sector_on_port && axis_req.tlast && sector_ta_q);
      reach_end_closing : cover (end_report && end_closing_q && read_end_aborted);
      reach_end_alone : cover (end_report && !end_closing_q && tlast_handshake_q);
      reach_end_records_full : cover (end_write && (ends_q == EndCntWidth'(ReadsWaiting - 1)));
      reach_spill : cover (u_outbuf.empty_alloc && u_outbuf.queue_full);
      reach_spill_last :
      cover (u_outbuf.empty_alloc &&
          (int'(u_outbuf.queue_count_q) == QueueDepth + ReadsWaiting - 2));
      reach_spill_tlast : cover (sector_on_port && axis_req.tlast && sector_spill_q);
      reach_run_trunc_tlast : cover (u_outbuf.issue_tlast && !u_outbuf.own && u_outbuf.run_trunc);
      reach_end_trunc : cover (op_close && ob_ctl_i.trunc && !ob_ctl_i.aborted);
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      framer_kind_known : assume (!ob_valid_i || (ob_ctl_i.kind != 2'd3));
      framer_sos_closed : assume (!op_sos || !open_q);
      framer_more_open : assume (!(op_more || op_close) || open_q);
      framer_end_closed : assume (!op_end || !open_q);
      framer_length_range :
      assume (!op_sos || ((ob_ctl_i.len_beats >= SectorBitsWidth'(LengthMin)) &&
          (ob_ctl_i.len_beats <= SectorBitsWidth'(SectorBeatsMax))));
      framer_eos_at_length :
      assume (!op_beat || (ob_ctl_i.eos == (op_sos ? (ob_ctl_i.len_beats == SectorBitsWidth'(1)) :
          ((written_q + 1'b1) == last_len_q))));
      framer_trunc_ends_read :
      assume (!(ob_valid_i && ob_ctl_i.trunc) || (op_close && ob_ctl_i.read_end));
      framer_flags_on_close :
      assume (!(ob_valid_i && (ob_ctl_i.ta || ob_ctl_i.read_end)) || op_eos);
      framer_aborted_on_end : assume (!(ob_valid_i && ob_ctl_i.aborted) || end_write);
      framer_length_per_read : assume (!(op_sos && read_open_q) || (new_len == last_len_q));
      framer_reads_waiting : assume (!read_start || (ends_q != EndCntWidth'(ReadsWaiting)));
      framer_sector_room : assume (!op_sos || (outstanding_q != SectorCntWidth'(SectorsMax)));
    end
  end

  // ===========================================================================
  // Port and admission properties
  // ===========================================================================

  // These need no tracker and are proved without a bound, together with the
  // two invariants that tie the framer state to the design
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      framer_open_matches : assert (open_q == u_outbuf.wr_open_q);
      framer_refusing_matches : assert (refusing_q == u_outbuf.wr_refusing_q);

      axis_valid_held : assert (!stall_q || axis_req.tvalid);
      axis_payload_stable : assert (!stall_q || (axis_req == prev_req_q));

      refusal_no_holes : assert (!(op_more && refusing_q) || !accept);
      overflow_pulse : assert (overflow == overflow_due_q);

      sector_stat : assert (stat == stat_due_q);
      end_aborted_with_end : assert (!read_end_aborted || read_end);

    end
  end

  // ===========================================================================
  // Tracker properties
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni && Trackers[0]) begin
      beat_leaves_with_data :
      assert (!beat_hit || (axis_req.tdata == (beat_accepted_q ? beat_data_q : '0)));
      beat_leaves_once : assert (!beat_missed);
      beat_passed_refused : assert (!(beat_arm && beat_passed) || !accept);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && Trackers[1]) begin
      sector_within_length : assert (!sector_on_port || (port_beat_q < sector_len_q));
      sector_tlast_at_length : assert (!sector_on_port || (axis_req.tlast == sector_last));
      sector_sos_first :
      assert (!sector_on_port || (axis_req.tuser[TuserSos] == (port_beat_q == '0)));
      sector_flags_on_tlast :
      assert (!sector_on_port || axis_req.tlast || (axis_req.tuser[TuserWidth-1:1] == '0));
      sector_tlast_after_close : assert (!(sector_on_port && axis_req.tlast) || sector_closed_q);
      sector_overflow_flag :
      assert (!(sector_on_port && axis_req.tlast) ||
          (axis_req.tuser[TuserOverflow] == sector_refused_q));
      sector_trunc_flag :
      assert (!(sector_on_port && axis_req.tlast) ||
          (axis_req.tuser[TuserTrunc] == sector_trunc_q));
      sector_ta_flag :
      assert (!(sector_on_port && axis_req.tlast) || (axis_req.tuser[TuserTa] == sector_ta_q));
      sector_padded_zero :
      assert (!(sector_on_port && (port_beat_q >= sector_written_q)) || (axis_req.tdata == '0));
      sector_opened_first : assert (!axis_req.tvalid || (outstanding_q != '0));
      sector_open_stays : assert (!(tlast_handshake && open_q) || (outstanding_q > 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && Trackers[2]) begin
      end_none_lost : assert (ends_held == ends_q);
      end_aborted_none_lost : assert (aborted_held == aborted_q);
      end_drained : assert (!((outstanding_q == '0) && (ends_q != '0)) || read_end);
      end_report_not_early : assert (!end_report || end_due);
      end_report_when_due : assert (!end_due || end_report);
      end_report_tlast : assert (!(end_report && end_closing_q) || tlast_handshake_q);
      end_report_aborted : assert (!end_report || (read_end_aborted == end_aborted_q));
      end_report_pending : assert (!read_end || (ends_q != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && Trackers[3]) begin
      axis_progress : assert (idle_q != IdleWidth'(IdleMax));
    end
  end

endmodule
