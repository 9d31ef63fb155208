// =============================================================================
// rfl_outbuf.sv : elastic output buffer and AXI4-Stream master
// =============================================================================

module rfl_outbuf
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg        = RflCfgDefault,
    parameter type      axis_req_t = rfl_axis_req_t,
    parameter type      axis_rsp_t = rfl_axis_rsp_t
) (
    input  logic                                           clk_i,
    // Reset also disables the concurrent assertions
    // verilator lint_off SYNCASYNCNET
    input  logic                                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                           ob_valid_i,
    input  rfl_ob_ctl_t                                    ob_ctl_i,
    input  logic             [Cfg.lanes-1:0][LlrWidth-1:0] ob_data_i,
    output axis_req_t                                      axis_req_o,
    input  axis_rsp_t                                      axis_rsp_i,
    output logic                                           read_end_o,
    output logic                                           read_end_aborted_o,
    output logic                                           overflow_o,
    output rfl_sector_stat_t                               stat_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned BeatWidth = Lanes * LlrWidth;
  localparam int unsigned SectorBeatsMax = Cfg.sector_bits_max / Lanes;
  localparam int unsigned Capacity = 2 * SectorBeatsMax;
  localparam int unsigned OccWidth = $clog2(Capacity + 1);
  localparam int unsigned LenWidth = $clog2(SectorBeatsMax + 1);
  localparam int unsigned QueueDepth = Cfg.sector_queue_depth;
  localparam int unsigned ReadsWaiting = Cfg.reads_waiting;
  // A refused sector of a new length begins an open read, and the read of the
  // newest stored entry is open too, so one spill entry per other open read
  // is enough.
  localparam int unsigned SpillEntries = ReadsWaiting - 1;
  localparam int unsigned QueueSlots = QueueDepth + SpillEntries;
  localparam int unsigned QueueIdxWidth = $clog2(QueueSlots);
  localparam int unsigned QueueCntWidth = $clog2(QueueSlots + 1);
  localparam int unsigned RunWidth = 16;
  localparam int unsigned TagWidth = RunWidth + QueueIdxWidth + 1;
  localparam int unsigned EndDepth = ReadsWaiting;
  localparam int unsigned EndIdxWidth = $clog2(EndDepth);
  localparam int unsigned EndCntWidth = $clog2(EndDepth + 1);

  // Next index of a ring, shared by the queue and the records
  function automatic int unsigned ring_next(int unsigned index, int unsigned depth);
    return (index + 1 == depth) ? 0 : index + 1;
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Framer operation
  logic                                   op_beat;
  logic                                   op_close;
  logic                                   op_end;
  logic                                   op_sos;
  logic                                   op_more;
  logic                                   op_eos;
  logic [     LenWidth-1:0]               new_len;

  // Write side
  logic                                   wr_open_q;
  logic                                   wr_in_run_q;
  logic                                   wr_empty_q;
  logic                                   wr_refusing_q;
  logic [     TagWidth-1:0]               wr_seq_q;
  logic [     OccWidth-1:0]               occupancy_q;
  logic                                   buffer_full;
  logic                                   queue_full;
  logic                                   queue_empty;
  logic                                   first_accept;
  logic                                   first_refuse;
  logic                                   join_match;
  logic                                   run_join;
  logic                                   empty_alloc;
  logic                                   alloc;
  logic                                   more_accept;
  logic                                   more_refuse;
  logic                                   beat_accept;
  logic                                   open_now;
  logic                                   in_run_now;
  logic                                   empty_now;
  logic                                   close_own;
  logic                                   close_trunc;
  logic [QueueIdxWidth-1:0]               alloc_idx;
  logic [     LenWidth-1:0]               tail_stored_inc;
  logic [     RunWidth-1:0]               tail_run_inc;

  // Sector queue
  logic [   QueueSlots-1:0][LenWidth-1:0] queue_len_q;
  logic [   QueueSlots-1:0][LenWidth-1:0] queue_stored_q;
  logic [   QueueSlots-1:0][RunWidth-1:0] queue_run_q;
  logic [   QueueSlots-1:0]               queue_overflow_q;
  logic [   QueueSlots-1:0]               queue_ta_q;
  logic [   QueueSlots-1:0]               queue_trunc_q;
  logic [QueueIdxWidth-1:0]               queue_head_q;
  logic [QueueIdxWidth-1:0]               queue_tail_q;
  logic [QueueCntWidth-1:0]               queue_count_q;

  // Read-end records
  logic [     TagWidth-1:0]               record_tag;
  logic                                   end_push;
  logic [     EndDepth-1:0][TagWidth-1:0] end_tag_q;
  logic [     EndDepth-1:0]               end_aborted_q;
  logic [     EndDepth-1:0]               end_trunc_q;
  logic [  EndIdxWidth-1:0]               end_head_q;
  logic [  EndIdxWidth-1:0]               end_tail_q;
  logic [  EndCntWidth-1:0]               end_count_q;
  logic                                   end_valid;
  logic                                   end_full;
  logic                                   end_fire;
  logic [  EndIdxWidth-1:0]               end_alloc_idx;
  logic [  EndIdxWidth-1:0]               end_look_idx;
  logic                                   end_look_valid;

  // Read side
  logic [     LenWidth-1:0]               rd_beat_q;
  logic [     RunWidth-1:0]               rd_run_q;
  logic [     TagWidth-1:0]               issue_seq_q;
  logic [     TagWidth-1:0]               sent_seq_q;
  logic [     LenWidth-1:0]               head_len;
  logic [     LenWidth-1:0]               head_stored;
  logic [     RunWidth-1:0]               head_run;
  logic                                   head_is_tail;
  logic                                   own;
  logic                                   need_data;
  logic                                   last_sector;
  logic                                   cur_open;
  logic                                   cur_final;
  logic                                   is_tlast;
  logic                                   end_pending;
  logic                                   run_trunc;
  logic                                   can_issue;
  logic                                   out_free;
  logic                                   issue;
  logic                                   issue_data;
  logic                                   issue_tlast;
  logic                                   join_head;
  logic                                   entry_done;
  logic                                   data_avail;
  logic [    BeatWidth-1:0]               data_beat;
  logic [     OccWidth-1:0]               data_level;

  // Port
  logic                                   out_valid_q;
  logic [    BeatWidth-1:0]               out_data_q;
  logic                                   out_last_q;
  logic [   TuserWidth-1:0]               out_user_q;
  logic [   TuserWidth-1:0]               issue_user;
  logic                                   tlast_handshake;
  logic                                   overflow_q;

  // ===========================================================================
  // Framer operation decode
  // ===========================================================================

  assign op_beat         = ob_valid_i && (ob_ctl_i.kind == ObBeat);
  assign op_close        = ob_valid_i && (ob_ctl_i.kind == ObClose);
  assign op_end          = ob_valid_i && (ob_ctl_i.kind == ObEnd);
  assign op_sos          = op_beat && ob_ctl_i.sos;
  assign op_more         = op_beat && !ob_ctl_i.sos && wr_open_q && !wr_refusing_q;
  assign op_eos          = (op_beat && ob_ctl_i.eos) || op_close;
  assign new_len         = ob_ctl_i.len_beats[LenWidth-1:0];

  // ===========================================================================
  // Admission
  // ===========================================================================

  assign buffer_full     = occupancy_q == OccWidth'(Capacity);
  assign queue_full      = queue_count_q >= QueueCntWidth'(QueueDepth);
  assign queue_empty     = queue_count_q == '0;

  // Sector start
  assign first_accept    = op_sos && !buffer_full && !queue_full;
  assign first_refuse    = op_sos && !first_accept;
  assign join_match      = !queue_empty && (queue_len_q[queue_tail_q] == new_len);
  assign run_join        = first_refuse && join_match;
  assign empty_alloc     = first_refuse && !join_match;
  assign alloc           = first_accept || empty_alloc;
  assign alloc_idx       = QueueIdxWidth'(ring_next(32'(queue_tail_q), QueueSlots));
  assign tail_stored_inc = queue_stored_q[queue_tail_q] + 1'b1;
  assign tail_run_inc    = queue_run_q[queue_tail_q] + 1'b1;

  // Continuation beats
  assign more_accept     = op_more && !buffer_full;
  assign more_refuse     = op_more && buffer_full;
  assign beat_accept     = first_accept || more_accept;

  // State of the sector that this operation closes
  assign open_now        = op_sos || wr_open_q;
  assign in_run_now      = op_sos ? run_join : wr_in_run_q;
  assign empty_now       = op_sos ? first_refuse : wr_empty_q;
  assign close_own       = op_eos && open_now && !in_run_now;

  // A truncated run sector has no entry for its flag. It always ends its read,
  // so the flag is kept in that read's end record instead.
  assign close_trunc     = op_eos && open_now && in_run_now && ob_ctl_i.trunc;

  // Read ends, tagged with the sectors opened so far
  assign record_tag      = wr_seq_q + TagWidth'(op_sos);
  assign end_push        = op_end || (op_eos && open_now && ob_ctl_i.read_end);

  // ===========================================================================
  // Write-side state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_open_q     <= 1'b0;
      wr_in_run_q   <= 1'b0;
      wr_empty_q    <= 1'b0;
      wr_refusing_q <= 1'b0;
      wr_seq_q      <= '0;
      occupancy_q   <= '0;
      overflow_q    <= 1'b0;
    end else begin
      if (op_sos) begin
        wr_open_q     <= !op_eos;
        wr_in_run_q   <= run_join;
        wr_empty_q    <= first_refuse;
        wr_refusing_q <= first_refuse && !op_eos;
      end else if (op_eos) begin
        wr_open_q     <= 1'b0;
        wr_refusing_q <= 1'b0;
      end else if (more_refuse) begin
        wr_refusing_q <= 1'b1;
      end
      wr_seq_q    <= record_tag;
      occupancy_q <= occupancy_q + OccWidth'(beat_accept) - OccWidth'(issue_data);
      overflow_q  <= first_refuse || more_refuse;
    end
  end

  // ===========================================================================
  // Sector queue
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_len_q      <= '0;
      queue_stored_q   <= '0;
      queue_run_q      <= '0;
      queue_overflow_q <= '0;
      queue_ta_q       <= '0;
      queue_trunc_q    <= '0;
      queue_head_q     <= '0;
      queue_tail_q     <= QueueIdxWidth'(QueueSlots - 1);
      queue_count_q    <= '0;
    end else begin
      for (int unsigned i = 0; i < QueueSlots; i++) begin
        if (alloc && (QueueIdxWidth'(i) == alloc_idx)) begin
          queue_len_q[i]      <= new_len;
          queue_stored_q[i]   <= LenWidth'(first_accept);
          queue_run_q[i]      <= '0;
          queue_overflow_q[i] <= empty_alloc;
          queue_ta_q[i]       <= close_own && !empty_now && ob_ctl_i.ta;
          queue_trunc_q[i]    <= close_own && ob_ctl_i.trunc;
        end else if (QueueIdxWidth'(i) == queue_tail_q) begin
          if (more_accept) begin
            queue_stored_q[i] <= tail_stored_inc;
          end
          if (more_refuse) begin
            queue_overflow_q[i] <= 1'b1;
          end
          if (run_join) begin
            queue_run_q[i] <= tail_run_inc;
          end
          if (close_own) begin
            queue_ta_q[i]    <= queue_ta_q[i] || (!empty_now && ob_ctl_i.ta);
            queue_trunc_q[i] <= queue_trunc_q[i] || ob_ctl_i.trunc;
          end
        end
      end

      if (entry_done) begin
        queue_head_q <= QueueIdxWidth'(ring_next(32'(queue_head_q), QueueSlots));
      end
      if (alloc) begin
        queue_tail_q <= alloc_idx;
      end
      queue_count_q <= queue_count_q + QueueCntWidth'(alloc) - QueueCntWidth'(entry_done);
    end
  end

  // ===========================================================================
  // Read-end records
  // ===========================================================================

  // An end fires once sent_seq_q has counted its last sector, one clock after
  // that tlast handshake. Firing at the handshake itself would carry tready
  // on into the sequencer.
  assign end_valid     = end_count_q != '0;
  assign end_full      = end_count_q == EndCntWidth'(EndDepth);
  assign end_fire      = end_valid && (end_tag_q[end_head_q] == sent_seq_q);
  assign end_alloc_idx = EndIdxWidth'(ring_next(32'(end_tail_q), EndDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_tag_q     <= '0;
      end_aborted_q <= '0;
      end_trunc_q   <= '0;
      end_head_q    <= '0;
      end_tail_q    <= EndIdxWidth'(EndDepth - 1);
      end_count_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < EndDepth; i++) begin
        if (end_push && (EndIdxWidth'(i) == end_alloc_idx)) begin
          end_tag_q[i]     <= record_tag;
          end_aborted_q[i] <= ob_ctl_i.aborted;
          end_trunc_q[i]   <= close_trunc;
        end
      end

      if (end_fire) begin
        end_head_q <= EndIdxWidth'(ring_next(32'(end_head_q), EndDepth));
      end
      if (end_push) begin
        end_tail_q <= end_alloc_idx;
      end
      end_count_q <= end_count_q + EndCntWidth'(end_push) - EndCntWidth'(end_fire);
    end
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  assign head_len = queue_len_q[queue_head_q];
  assign head_stored = queue_stored_q[queue_head_q];
  assign head_run = queue_run_q[queue_head_q];
  assign head_is_tail = queue_count_q == QueueCntWidth'(1);

  // Sector 0 of an entry is its own sector, later ones are its zero run
  assign own = rd_run_q == '0;
  assign need_data = own && (rd_beat_q < head_stored);
  assign last_sector = rd_run_q == head_run;
  assign cur_open     = head_is_tail && wr_open_q &&
      (own ? !wr_in_run_q : (wr_in_run_q && last_sector));
  assign cur_final = !cur_open || wr_refusing_q;
  assign is_tlast = (rd_beat_q + 1'b1) == head_len;

  // A tlast waits for the sector's close and for older read ends to be
  // reported. The read side looks past a record reported in this clock, so a
  // tlast can load in the clock of that report, as early as with an end
  // reported at the handshake itself. Every older end is then out of the
  // way, so the record looked at is also the one that holds TRUNCATED for a
  // run sector.
  assign end_look_idx = end_fire ? EndIdxWidth'(ring_next(32'(end_head_q), EndDepth)) : end_head_q;
  assign end_look_valid = end_fire ? (end_count_q > EndCntWidth'(1)) : end_valid;
  assign end_pending = end_look_valid && (end_tag_q[end_look_idx] == issue_seq_q);
  assign run_trunc = end_look_valid && end_trunc_q[end_look_idx] &&
      (end_tag_q[end_look_idx] == (issue_seq_q + 1'b1));

  assign can_issue    = !queue_empty && (need_data ? data_avail : cur_final) &&
      !(is_tlast && (cur_open || end_pending));
  assign out_free = !out_valid_q || axis_rsp_i.tready;
  assign issue = can_issue && out_free;
  assign issue_data = issue && need_data;
  assign issue_tlast = issue && is_tlast;

  // A sector joining the run of the head entry keeps that entry alive
  assign join_head = run_join && head_is_tail;
  assign entry_done = issue_tlast && last_sector && !join_head;

  always_comb begin
    issue_user                = '0;
    issue_user[TuserSos]      = rd_beat_q == '0;
    issue_user[TuserOverflow] = is_tlast && (own ? queue_overflow_q[queue_head_q] : 1'b1);
    issue_user[TuserTrunc]    = is_tlast && (own ? queue_trunc_q[queue_head_q] : run_trunc);
    issue_user[TuserTa]       = is_tlast && own && queue_ta_q[queue_head_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q   <= '0;
      rd_run_q    <= '0;
      issue_seq_q <= '0;
    end else if (issue) begin
      if (is_tlast) begin
        rd_beat_q   <= '0;
        rd_run_q    <= entry_done ? '0 : rd_run_q + 1'b1;
        issue_seq_q <= issue_seq_q + 1'b1;
      end else begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end
    end
  end

  rfl_ob_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (beat_accept),
      .push_data_i(ob_data_i),
      .pop_i      (issue_data),
      .avail_o    (data_avail),
      .pop_data_o (data_beat),
      .level_o    (data_level)
  );

  // ===========================================================================
  // AXI4-Stream port
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_user_q  <= '0;
      sent_seq_q  <= '0;
    end else begin
      if (out_free) begin
        out_valid_q <= issue;
      end
      if (issue) begin
        out_last_q <= is_tlast;
        out_user_q <= issue_user;
      end
      if (tlast_handshake) begin
        sent_seq_q <= sent_seq_q + 1'b1;
      end
    end
  end

  // Registered, so that tready stops at the flops of this unit
  rfl_sector_stat_t stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q.sent     <= tlast_handshake;
      stat_q.overflow <= tlast_handshake && out_user_q[TuserOverflow];
      stat_q.trunc    <= tlast_handshake && out_user_q[TuserTrunc];
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      out_data_q <= need_data ? data_beat : '0;
    end
  end

  assign tlast_handshake = out_valid_q && out_last_q && axis_rsp_i.tready;

  always_comb begin
    axis_req_o        = '0;
    axis_req_o.tvalid = out_valid_q;
    axis_req_o.tdata  = out_data_q;
    axis_req_o.tlast  = out_last_q;
    axis_req_o.tuser  = out_user_q;
  end

  // ===========================================================================
  // Reports
  // ===========================================================================

  assign read_end_o         = end_fire;
  assign read_end_aborted_o = end_fire && end_aborted_q[end_head_q];
  assign overflow_o         = overflow_q;
  assign stat_o             = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic      axis_stall_q;
  axis_req_t axis_prev_q;
  logic      port_in_sector_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axis_stall_q     <= 1'b0;
      axis_prev_q      <= '0;
      port_in_sector_q <= 1'b0;
    end else begin
      axis_stall_q <= axis_req_o.tvalid && !axis_rsp_i.tready;
      axis_prev_q  <= axis_req_o;
      if (axis_req_o.tvalid && axis_rsp_i.tready) begin
        port_in_sector_q <= !axis_req_o.tlast;
      end
    end
  end

  initial begin
    tdata_matches_lanes : assert ($bits(axis_req_o.tdata) == BeatWidth);
    reads_waiting_sized : assert (ReadsWaiting >= 2);
  end

  // AXI4-Stream
  axis_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !axis_stall_q || axis_req_o.tvalid);

  axis_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !axis_stall_q || (axis_req_o == axis_prev_q));

  axis_flags_on_tlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !axis_req_o.tvalid || axis_req_o.tlast || (axis_req_o.tuser[TuserWidth-1:1] == '0));

  axis_sos_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !axis_req_o.tvalid || (axis_req_o.tuser[TuserSos] == !port_in_sector_q));

  // Framer protocol
  framer_sos_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !op_sos || !wr_open_q);

  framer_beat_when_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((op_beat && !ob_ctl_i.sos) || op_close) || wr_open_q);

  framer_end_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !op_end || !wr_open_q);

  framer_length_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !op_sos || ((ob_ctl_i.len_beats != '0) &&
      (ob_ctl_i.len_beats <= SectorBitsWidth'(SectorBeatsMax))));

  framer_no_beat_past_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !more_accept || (queue_stored_q[queue_tail_q] < queue_len_q[queue_tail_q]));

  // Buffer accounting
  occupancy_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q <= OccWidth'(Capacity));

  occupancy_matches_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q == data_level);

  issue_has_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue_data || data_avail);

  queue_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count_q <= QueueCntWidth'(QueueSlots));

  queue_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc || (queue_count_q != QueueCntWidth'(QueueSlots)));

  stored_in_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !first_accept || (queue_count_q < QueueCntWidth'(QueueDepth)));

  refusal_has_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !first_refuse || !queue_empty);

  run_same_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !run_join || (queue_len_q[queue_tail_q] == new_len));

  run_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !run_join || (queue_run_q[queue_tail_q] != '1));

  // Read-end records
  end_records_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_count_q <= EndCntWidth'(EndDepth));

  end_records_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !end_push || !end_full || end_fire);

  trunc_ends_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(op_eos && open_now && ob_ctl_i.trunc) || ob_ctl_i.read_end);
`endif

endmodule
