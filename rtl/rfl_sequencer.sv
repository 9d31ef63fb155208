// =============================================================================
// rfl_sequencer.sv : fragment sequencer, front half and read accounting
// =============================================================================

module rfl_sequencer
  import rfl_pkg::*;
  import rfl_reg_pkg::DescLevelWidth;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  rd_gate_i,
    input  logic                                  enable_i,
    input  logic                                  abort_cmd_i,
    input  logic             [DescLevelWidth-1:0] abort_count_i,
    input  logic                                  preset_abort_i,
    input  logic                                  desc_rst_i,
    input  logic                                  desc_valid_i,
    input  logic             [DescLevelWidth-1:0] desc_count_i,
    input  rfl_desc_t                             desc_i,
    output logic                                  desc_pop_o,
    output logic                                  desc_flush_o,
    input  rfl_run_cfg_t                          cfg_regs_i,
    output rfl_run_cfg_t                          cfg_o,
    output rfl_seq_side_t                         side_o,
    output logic                                  frag_valid_o,
    output rfl_desc_t                             frag_o,
    input  logic                                  frag_pop_i,
    input  logic                                  frag_done_i,
    input  rfl_frag_status_e                      frag_status_i,
    output logic                                  abort_o,
    input  logic                                  rate_err_i,
    input  logic                                  read_end_i,
    input  logic                                  read_end_aborted_i,
    output rfl_event_t                            event_o,
    output logic             [ReadCountWidth-1:0] reads_finished_o,
    output logic                                  busy_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned ScheduleWidth = BitCountWidth + 1;
  localparam int unsigned FirstCountWidth = unsigned'($clog2(Cfg.inflight_depth + 1));

  localparam rfl_run_cfg_t CfgReset = rfl_reg_pkg::run_cfg_reset(Cfg.fir_taps);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  logic                            gate_q;
  logic                            rise;
  logic                            usable;
  logic                            pop_q;
  logic                            popping;
  logic                            skipped_pop;

  logic                            active_q;
  logic                            discard_q;
  logic                            active_now;
  logic                            discard_now;
  logic                            nodesc_abort_q;
  logic                            fragment_on_q;
  logic                            first_q;
  logic      [  ScheduleWidth-1:0] schedule_q;

  logic                            framer_fail;
  logic                            abort_marked;
  logic                            local_abort;
  logic                            cmd_abort;
  logic                            rate_abort;
  logic                            abort_go;

  logic                            accept;
  logic                            pop_discard;
  logic                            no_desc;
  logic                            read_start;
  logic                            reads_full;
  logic                            starts_read;
  rfl_desc_t                       push_desc;

  logic                            queue_full;
  logic                            queue_live;
  logic                            head_fresh;
  logic      [FirstCountWidth-1:0] killed_firsts;

  logic      [ ReadCountWidth-1:0] open_reads_q;
  logic      [ ReadCountWidth-1:0] open_reads_d;
  logic      [ ReadCountWidth-1:0] reads_open;
  logic      [ ReadCountWidth-1:0] stale_reads_q;
  logic      [ ReadCountWidth-1:0] stale_reads_d;
  logic      [ ReadCountWidth-1:0] finished_q;
  logic      [ ReadCountWidth-1:0] finished_step;
  logic                            pop_first;
  logic                            pop_stale_first;
  logic                            end_counted;

  logic                            busy;

  // ===========================================================================
  // Abort sources
  // ===========================================================================

  // A command finds work when a read is active or a descriptor pushed before
  // it is left once the pop in flight has gone. The presetn abort comes
  // with a FIFO reset, so only a read counts for it.
  assign framer_fail  = frag_done_i && (frag_status_i != FragOk);
  assign abort_marked = abort_count_i > DescLevelWidth'(pop_q);
  assign cmd_abort    = (abort_cmd_i && (busy || abort_marked)) || (preset_abort_i && busy);
  assign rate_abort   = rate_err_i && busy;
  assign local_abort  = framer_fail || rate_abort || nodesc_abort_q;
  assign abort_go     = local_abort || cmd_abort;
  assign abort_o      = abort_go && !framer_fail;

  // ===========================================================================
  // Descriptor flush
  // ===========================================================================

  // The FIFO drops the descriptors of an abort in its own clock and already
  // shows the first one after them. A command drops those before its mark,
  // and an abort raised here every one that the read side sees. A pop
  // leaving in that clock takes the old head, which is then not shown.
  // verilog_format: off
  assign desc_flush_o = local_abort;
  assign skipped_pop  = (abort_cmd_i && (abort_count_i != '0)) || local_abort;
  assign popping      = desc_pop_o && !skipped_pop;
  // verilog_format: on

  // ===========================================================================
  // Front half decision
  // ===========================================================================

  // The pop leaves registered, so that rd_gate_i stops at the flops of this
  // unit. The FIFO still shows the popped head in the next clock, which is
  // therefore taken as one without a descriptor.
  assign rise = rd_gate_i && !gate_q;
  assign usable = desc_valid_i && !desc_rst_i && !popping;

  // A rise in the clock of an abort is judged in the state the abort leaves
  assign discard_now = discard_q || abort_go;
  assign active_now = active_q && !abort_go;
  assign read_start = discard_now ? desc_i.restart : desc_i.first;

  // Reads open now. Those that an abort drops before the framer are finished
  // in its clock.
  assign reads_open = open_reads_q + ReadCountWidth'(killed_firsts);
  assign reads_full  = abort_go ? (32'(open_reads_q) >= Cfg.reads_waiting) :
      (32'(reads_open) >= Cfg.reads_waiting);

  always_comb begin
    accept      = 1'b0;
    pop_discard = 1'b0;
    no_desc     = 1'b0;
    if (rise && enable_i) begin
      if (!usable) begin
        no_desc = 1'b1;
      end else if (discard_now ? !desc_i.restart : (!active_now && !desc_i.first)) begin
        pop_discard = 1'b1;
      end else if (queue_full || (read_start && reads_full)) begin
        no_desc = 1'b1;
      end else begin
        accept = 1'b1;
      end
    end
  end

  assign starts_read = accept && read_start;

  // A FIFO reset in the clock of the pop has emptied the FIFO already
  assign desc_pop_o  = pop_q && !desc_rst_i;

  always_comb begin
    push_desc       = desc_i;
    push_desc.first = starts_read;
  end

  // ===========================================================================
  // Front half state
  // ===========================================================================

  // The gate resets high, so a gate already high when the reset ends is no rise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q         <= 1'b1;
      active_q       <= 1'b0;
      discard_q      <= 1'b0;
      nodesc_abort_q <= 1'b0;
      pop_q          <= 1'b0;
    end else begin
      gate_q         <= rd_gate_i;
      nodesc_abort_q <= no_desc && active_q && !abort_go;
      pop_q          <= accept || pop_discard;
      if (accept) begin
        active_q  <= !desc_i.last;
        discard_q <= 1'b0;
      end else if (abort_go) begin
        active_q  <= 1'b0;
        discard_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Configuration capture
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_o <= CfgReset;
    end else if (starts_read) begin
      cfg_o <= cfg_regs_i;
    end
  end

  // ===========================================================================
  // Acquisition schedule and sideband
  // ===========================================================================

  logic                              fragment_on;
  logic                              first_now;
  logic          [ScheduleWidth-1:0] schedule_now;
  logic          [ScheduleWidth-1:0] schedule_next;
  logic          [BitCountWidth-1:0] acq_dft_start;
  logic          [BitCountWidth-1:0] acq_dft_end;
  logic          [BitCountWidth-1:0] acq_track;
  logic          [BitCountWidth-1:0] acq_lms;
  logic          [BitCountWidth-1:0] acq_ta;
  rfl_seq_side_t                     side_d;

  assign fragment_on = rd_gate_i && (rise ? accept : fragment_on_q);
  assign first_now = rise ? starts_read : first_q;
  assign schedule_now = rise ? '0 : schedule_q;

  // The count saturates past the widest register value, so late flags hold.
  assign schedule_next = schedule_now[BitCountWidth] ?
      schedule_now : schedule_now + ScheduleWidth'(Lanes);

  // The rise word of a first fragment compares against the values being captured
  assign acq_dft_start = starts_read ? cfg_regs_i.acq_dft_start : cfg_o.acq_dft_start;
  assign acq_dft_end = starts_read ? cfg_regs_i.acq_dft_end : cfg_o.acq_dft_end;
  assign acq_track = starts_read ? cfg_regs_i.acq_track : cfg_o.acq_track;
  assign acq_lms = starts_read ? cfg_regs_i.acq_lms : cfg_o.acq_lms;
  assign acq_ta = starts_read ? cfg_regs_i.acq_ta : cfg_o.acq_ta;

  always_comb begin
    side_d = '0;
    side_d.rg = fragment_on;
    side_d.rise = fragment_on && rise;
    side_d.first = fragment_on && first_now;
    side_d.pre = fragment_on && (schedule_now < ScheduleWidth'(acq_track));
    side_d.dft   = fragment_on && (schedule_now >= ScheduleWidth'(acq_dft_start)) &&
        (schedule_now < ScheduleWidth'(acq_dft_end));
    side_d.lms = fragment_on && (schedule_now >= ScheduleWidth'(acq_lms));
    side_d.ta_en = fragment_on && (schedule_now >= ScheduleWidth'(acq_ta));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fragment_on_q <= 1'b0;
      first_q       <= 1'b0;
      schedule_q    <= '0;
      side_o        <= '0;
    end else begin
      fragment_on_q <= fragment_on;
      first_q       <= first_now;
      schedule_q    <= schedule_next;
      side_o        <= side_d;
    end
  end

  // ===========================================================================
  // In-flight queue
  // ===========================================================================

  rfl_seq_inflight #(
      .Cfg(Cfg)
  ) u_inflight (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (accept),
      .desc_i       (push_desc),
      .kill_i       (abort_go),
      .stale_i      (desc_rst_i),
      .pop_i        (frag_pop_i),
      .valid_o      (frag_valid_o),
      .desc_o       (frag_o),
      .head_fresh_o (head_fresh),
      .full_o       (queue_full),
      .live_o       (queue_live),
      .live_firsts_o(killed_firsts)
  );

  // ===========================================================================
  // Read accounting
  // ===========================================================================

  // Reads whose first fragment reached the framer end with read_end_i, in
  // order. Those opened before a descriptor FIFO reset are the oldest, so a
  // count of them is enough to keep their ends out of the finished count.
  assign pop_first       = frag_pop_i && frag_valid_o && frag_o.first;
  assign pop_stale_first = pop_first && !head_fresh;
  assign end_counted     = read_end_i && (stale_reads_q == '0);

  assign open_reads_d    = open_reads_q + ReadCountWidth'(pop_first) - ReadCountWidth'(read_end_i);

  always_comb begin
    if (desc_rst_i) begin
      stale_reads_d = open_reads_d;
    end else begin
      stale_reads_d = stale_reads_q + ReadCountWidth'(pop_stale_first) -
          ReadCountWidth'(read_end_i && !end_counted);
    end
  end

  assign finished_step = ReadCountWidth'(pop_discard && desc_i.first) +
      ReadCountWidth'(end_counted) + (abort_go ? ReadCountWidth'(killed_firsts) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_reads_q  <= '0;
      stale_reads_q <= '0;
      finished_q    <= '0;
    end else begin
      open_reads_q  <= open_reads_d;
      stale_reads_q <= stale_reads_d;
      finished_q    <= desc_rst_i ? '0 : finished_q + finished_step;
    end
  end

  assign reads_finished_o = finished_q;
  assign busy             = active_q || queue_live || (open_reads_q != '0);
  assign busy_o           = busy;

  // ===========================================================================
  // Events
  // ===========================================================================

  rfl_event_t event_d;

  always_comb begin
    event_d              = '0;
    event_d.read_done    = read_end_i && !read_end_aborted_i;
    event_d.no_desc      = no_desc;
    event_d.discard      = pop_discard;
    event_d.sync_timeout = frag_done_i && (frag_status_i == FragSyncTimeout);
    event_d.rg_drop      = frag_done_i && (frag_status_i == FragRgDrop);
    event_d.rate_err     = rate_err_i;
    event_d.cmd_abort    = cmd_abort;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
    end else begin
      event_o <= event_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the disable clauses below only, never by logic.

  property p_pop_needs_desc;
    @(posedge clk_i) disable iff (!rst_ni) popping |-> desc_valid_i && !desc_rst_i;
  endproperty
  assert property (p_pop_needs_desc);

  property p_one_front_action;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {accept, pop_discard, no_desc}
    );
  endproperty
  assert property (p_one_front_action);

  property p_frag_pop_needs_entry;
    @(posedge clk_i) disable iff (!rst_ni) frag_pop_i |-> frag_valid_o;
  endproperty
  assert property (p_frag_pop_needs_entry);

  property p_read_end_has_read;
    @(posedge clk_i) disable iff (!rst_ni) read_end_i |-> (open_reads_q != '0) || pop_first;
  endproperty
  assert property (p_read_end_has_read);

  property p_open_reads_no_wrap;
    @(posedge clk_i) disable iff (!rst_ni) pop_first && !read_end_i |-> open_reads_q != '1;
  endproperty
  assert property (p_open_reads_no_wrap);

  property p_reads_within_limit;
    @(posedge clk_i) disable iff (!rst_ni)
        32'(open_reads_q) + 32'(killed_firsts) <= Cfg.reads_waiting;
  endproperty
  assert property (p_reads_within_limit);

  property p_stale_within_open;
    @(posedge clk_i) disable iff (!rst_ni) stale_reads_q <= open_reads_q;
  endproperty
  assert property (p_stale_within_open);

  property p_abort_not_doubled;
    @(posedge clk_i) disable iff (!rst_ni) abort_o |-> !framer_fail;
  endproperty
  assert property (p_abort_not_doubled);

  property p_side_quiet_outside_rg;
    @(posedge clk_i) disable iff (!rst_ni) !side_o.rg |-> side_o == '0;
  endproperty
  assert property (p_side_quiet_outside_rg);

  property p_no_pop_behind_pop;
    @(posedge clk_i) disable iff (!rst_ni) popping |-> !(accept || pop_discard);
  endproperty
  assert property (p_no_pop_behind_pop);

  property p_no_rise_behind_pop;
    @(posedge clk_i) disable iff (!rst_ni) accept || pop_discard |=> !rise;
  endproperty
  assert property (p_no_rise_behind_pop);

  property p_flush_empties_fifo;
    @(posedge clk_i) disable iff (!rst_ni) desc_flush_o |-> !desc_valid_i && desc_count_i == '0;
  endproperty
  assert property (p_flush_empties_fifo);

  property p_no_accept_in_flush;
    @(posedge clk_i) disable iff (!rst_ni) desc_flush_o |-> !accept && !pop_discard;
  endproperty
  assert property (p_no_accept_in_flush);

  property p_no_accept_in_discard_without_restart;
    @(posedge clk_i) disable iff (!rst_ni) accept && discard_now |-> desc_i.restart;
  endproperty
  assert property (p_no_accept_in_discard_without_restart);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
