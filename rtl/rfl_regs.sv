// =============================================================================
// rfl_regs.sv : register block and clock crossings
// =============================================================================

module rfl_regs
  import rfl_pkg::*;
  import rfl_reg_pkg::*;
#(
    parameter rfl_cfg_t Cfg       = RflCfgDefault,
    parameter type      apb_req_t = rfl_apb_req_t,
    parameter type      apb_rsp_t = rfl_apb_rsp_t
) (
    // pclk domain
    input  logic                                                pclk_i,
    input  logic                                                prst_ni,
    input  apb_req_t                                            apb_req_i,
    output apb_rsp_t                                            apb_rsp_o,
    output logic                                                irq_o,
    // clk domain
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    output logic                                                desc_valid_o,
    output rfl_desc_t                                           desc_o,
    input  logic                                                desc_pop_i,
    input  logic                                                desc_flush_i,
    output logic                                                desc_rst_o,
    output logic             [DescLevelWidth-1:0]               desc_count_o,
    output logic                                                enable_o,
    output logic                                                abort_cmd_o,
    output logic             [DescLevelWidth-1:0]               abort_count_o,
    output logic                                                fir_reload_o,
    output logic                                                preset_abort_o,
    output rfl_run_cfg_t                                        cfg_o,
    input  rfl_event_t                                          event_i,
    input  rfl_sector_stat_t                                    sector_stat_i,
    input  logic                                                busy_i,
    input  logic                                                lock_i,
    input  logic             [  SyncErrWidth-1:0]               sync_errs_i,
    input  logic             [ReadCountWidth-1:0]               reads_finished_i,
    input  logic             [       MaxTaps-1:0][TapWidth-1:0] taps_i
);

  localparam int unsigned Taps = Cfg.fir_taps;
  localparam int unsigned DescDepth = Cfg.desc_depth;
  localparam int unsigned MarkWidth = DescLevelWidth + 4;
  localparam int unsigned CommandBits = 3;
  localparam int unsigned CmdAbort = 0;
  localparam int unsigned CmdReload = 1;
  localparam int unsigned CmdClear = 2;

  // ===========================================================================
  // Descriptor FIFO
  // ===========================================================================

  logic                            desc_push;
  rfl_desc_t                       desc_push_data;
  logic                            desc_full;
  logic      [$clog2(DescDepth):0] desc_level_raw;
  logic      [ DescLevelWidth-1:0] desc_level;
  logic      [$clog2(DescDepth):0] desc_wptr;
  logic      [$clog2(DescDepth):0] desc_rptr;
  logic                            desc_wrst;
  logic                            desc_rrst;
  logic                            desc_wpeer_rst;
  logic                            desc_rpeer_rst;
  logic                            desc_skip;
  logic                            desc_drop;
  // verilator lint_off UNUSEDSIGNAL
  // Only the first flag of a dropped descriptor is counted
  rfl_desc_t                       desc_drop_data;
  // verilator lint_on UNUSEDSIGNAL
  logic      [      MarkWidth-1:0] abort_mark_seen_q;

  rfl_cdc_fifo #(
      .entry_t(rfl_desc_t),
      .Depth  (DescDepth)
  ) u_desc_fifo (
      .w_clk_i      (pclk_i),
      .w_rst_ni     (prst_ni),
      .w_push_i     (desc_push),
      .w_data_i     (desc_push_data),
      .w_full_o     (desc_full),
      .w_level_o    (desc_level_raw),
      .w_ptr_o      (desc_wptr),
      .w_rst_o      (desc_wrst),
      .w_peer_rst_o (desc_wpeer_rst),
      .r_clk_i      (clk_i),
      .r_rst_ni     (rst_ni),
      .r_valid_o    (desc_valid_o),
      .r_data_o     (desc_o),
      .r_pop_i      (desc_pop_i),
      .r_skip_i     (desc_skip),
      .r_skip_ptr_i (DescLevelWidth'(abort_mark_seen_q)),
      .r_flush_i    (desc_flush_i),
      .r_drop_o     (desc_drop),
      .r_drop_data_o(desc_drop_data),
      .r_level_o    (desc_count_o),
      .r_ptr_o      (desc_rptr),
      .r_rst_o      (desc_rrst),
      .r_peer_rst_o (desc_rpeer_rst)
  );

  assign desc_level = desc_wrst ? '0 : desc_level_raw;
  assign desc_rst_o = desc_rrst;

  // ===========================================================================
  // Register file
  // ===========================================================================

  logic                            enable_reg;
  logic          [CommandBits-1:0] cmd_toggle;
  logic                            chan_reset;
  rfl_snapshot_t                   snapshot;
  logic                            snapshot_update;

  rfl_regs_file #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_file (
      .pclk_i             (pclk_i),
      .prst_ni            (prst_ni),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .irq_o              (irq_o),
      .desc_push_o        (desc_push),
      .desc_o             (desc_push_data),
      .desc_full_i        (desc_full),
      .desc_rst_i         (desc_wrst),
      .desc_level_i       (desc_level),
      .enable_o           (enable_reg),
      .abort_toggle_o     (cmd_toggle[CmdAbort]),
      .fir_reload_toggle_o(cmd_toggle[CmdReload]),
      .cnt_clear_toggle_o (cmd_toggle[CmdClear]),
      .cfg_o              (cfg_o),
      .chan_reset_i       (chan_reset),
      .snapshot_i         (snapshot),
      .snapshot_update_i  (snapshot_update)
  );

  // ===========================================================================
  // Levels into clk and pclk
  // ===========================================================================

  rfl_sync #(
      .Width (1),
      .Stages(2)
  ) u_enable_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (enable_reg),
      .q_o   (enable_o)
  );

  rfl_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(StatusReset[StatusChanResetLsb])
  ) u_chan_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (~rst_ni),
      .q_o   (chan_reset)
  );

  // ===========================================================================
  // Abort mark
  // ===========================================================================

  // An ABORT write marks the FIFO write position, so that its flush removes
  // exactly the descriptors pushed before it. The mark travels with the abort
  // toggle and is held until the clk side echoes the toggle. A write while a
  // mark is in flight waits, and a later write moves the waiting mark.
  // Writes in the FIFO's combined reset are dropped, because the reset that
  // raised it has already flushed the FIFO and stopped the read.

  logic [MarkWidth-1:0] push_count_q;

  // Write position with four more bits than the FIFO pointer, so that a mark
  // that the head has already passed is never read as one ahead of it. It
  // counts the pushes that the FIFO takes, so its low bits are w_ptr_o.
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      push_count_q <= '0;
    end else if (desc_wrst) begin
      push_count_q <= '0;
    end else if (desc_push && !desc_full) begin
      push_count_q <= push_count_q + MarkWidth'(1);
    end
  end

  logic                 abort_toggle_seen_q;
  logic                 abort_write;
  logic                 abort_req_q;
  logic                 abort_ack;
  logic                 abort_busy;
  logic                 abort_wait_q;
  logic                 abort_launch;
  logic [MarkWidth-1:0] abort_mark_q;
  logic [MarkWidth-1:0] abort_wait_mark_q;

  assign abort_write  = (cmd_toggle[CmdAbort] ^ abort_toggle_seen_q) & ~desc_wrst;
  assign abort_busy   = abort_req_q ^ abort_ack;
  assign abort_launch = (abort_write | abort_wait_q) & ~abort_busy & ~desc_wrst;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      abort_toggle_seen_q <= 1'b0;
      abort_req_q         <= 1'b0;
      abort_wait_q        <= 1'b0;
      abort_mark_q        <= '0;
      abort_wait_mark_q   <= '0;
    end else begin
      abort_toggle_seen_q <= cmd_toggle[CmdAbort];
      abort_wait_q        <= (abort_wait_q | abort_write) & ~abort_launch & ~desc_wrst;
      if (abort_write) begin
        abort_wait_mark_q <= push_count_q;
      end
      if (abort_launch) begin
        abort_req_q  <= ~abort_req_q;
        abort_mark_q <= abort_write ? push_count_q : abort_wait_mark_q;
      end
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================

  // The toggles return to zero with presetn_ni, and the clk flops with
  // rst_ni, which looks like a command. Edges are registered once more and
  // dropped while the FIFO's combined reset is active, which both resets
  // raise before such an edge can get through.

  logic [   CommandBits-1:0] cmd_cross;
  logic [   CommandBits-1:0] cmd_sync;
  logic [   CommandBits-1:0] cmd_prev_q;
  logic [   CommandBits-1:0] cmd_edge_q;
  logic [   CommandBits-1:0] cmd_pulse;
  logic [DescLevelWidth-1:0] abort_ahead;

  always_comb begin
    cmd_cross           = cmd_toggle;
    cmd_cross[CmdAbort] = abort_req_q;
  end

  rfl_sync #(
      .Width (CommandBits),
      .Stages(2)
  ) u_cmd_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (cmd_cross),
      .q_o   (cmd_sync)
  );

  // The mark is taken with the toggle edge, while the pclk side still holds it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_prev_q        <= '0;
      cmd_edge_q        <= '0;
      abort_mark_seen_q <= '0;
    end else begin
      cmd_prev_q <= cmd_sync;
      cmd_edge_q <= cmd_sync ^ cmd_prev_q;
      if (cmd_sync[CmdAbort] ^ cmd_prev_q[CmdAbort]) begin
        abort_mark_seen_q <= abort_mark_q;
      end
    end
  end

  rfl_sync #(
      .Width (1),
      .Stages(2)
  ) u_abort_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (cmd_prev_q[CmdAbort]),
      .q_o   (abort_ack)
  );

  // Read position with the same four extra bits, from the moves of the head
  logic [     MarkWidth-1:0] head_count_q;
  logic [DescLevelWidth-1:0] head_ptr_q;
  logic [     MarkWidth-1:0] head_position;
  logic [     MarkWidth-1:0] mark_distance;
  logic                      mark_passed;

  assign head_position = head_count_q + MarkWidth'(DescLevelWidth'(desc_rptr - head_ptr_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_count_q <= '0;
      head_ptr_q   <= '0;
    end else if (desc_rrst) begin
      head_count_q <= '0;
      head_ptr_q   <= '0;
    end else begin
      head_count_q <= head_position;
      head_ptr_q   <= desc_rptr;
    end
  end

  // Descriptors between the read position and the mark. A flush of the
  // channel can carry the head past a mark still in flight.
  assign mark_distance = abort_mark_seen_q - head_position;
  assign mark_passed   = mark_distance[MarkWidth-1] || (32'(mark_distance) > DescDepth);
  assign abort_ahead   = mark_passed ? '0 : DescLevelWidth'(mark_distance);
  assign abort_count_o = abort_ahead;

  assign cmd_pulse     = desc_rrst ? '0 : cmd_edge_q;
  assign abort_cmd_o   = cmd_pulse[CmdAbort];
  assign fir_reload_o  = cmd_pulse[CmdReload];

  // The FIFO drops the descriptors before the mark in the clock of the
  // command, and all it shows in the clock of desc_flush_i, so the channel
  // already sees the first one after them
  assign desc_skip     = abort_cmd_o && !mark_passed;

  // ===========================================================================
  // Reads flushed by an abort
  // ===========================================================================

  // A dropped first descriptor is a finished read for the configuration lock.
  // The channel never pops it, so it is counted here as it leaves the FIFO.

  logic [ReadCountWidth-1:0] flushed_reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_reads_q <= '0;
    end else if (desc_rrst) begin
      flushed_reads_q <= '0;
    end else if (desc_drop && desc_drop_data.first) begin
      flushed_reads_q <= flushed_reads_q + ReadCountWidth'(1);
    end
  end

  // ===========================================================================
  // presetn_ni alone while the channel runs
  // ===========================================================================

  logic preset_seen_q;
  logic preset_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preset_seen_q  <= 1'b1;
      preset_abort_q <= 1'b0;
    end else begin
      preset_seen_q  <= desc_rpeer_rst;
      preset_abort_q <= desc_rpeer_rst & ~preset_seen_q;
    end
  end

  assign preset_abort_o = preset_abort_q;

  // ===========================================================================
  // Counters and snapshot
  // ===========================================================================

  logic          [CounterCount-1:0][CountWidth-1:0] counters;
  rfl_snapshot_t                                    live;

  rfl_regs_counters u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (cmd_pulse[CmdClear] | desc_rrst),
      .sector_stat_i (sector_stat_i),
      .sync_timeout_i(event_i.sync_timeout),
      .ta_i          (event_i.ta),
      .discard_i     (event_i.discard),
      .counters_o    (counters)
  );

  always_comb begin
    live                = '0;
    live.busy           = busy_i;
    live.lock           = lock_i;
    live.sync_errs      = sync_errs_i;
    live.reads_finished = reads_finished_i + flushed_reads_q;
    live.counters       = counters;
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      live.taps[tap] = taps_i[tap];
    end
  end

  rfl_regs_snapshot u_snapshot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .crst_i    (desc_rrst),
      .live_i    (live),
      .event_i   (event_i),
      .pclk_i    (pclk_i),
      .prst_ni   (prst_ni),
      .pcrst_i   (desc_wrst),
      .snapshot_o(snapshot),
      .update_o  (snapshot_update)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (unsigned'($clog2(DescDepth)) + 1 != DescLevelWidth) begin : gen_level_check
    $error("DESC_LEVEL does not fit the descriptor FIFO depth");
  end

  // The reset disables the properties, which is not a second reset path
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) preset_abort_o |=> !preset_abort_o)
  else $error("presetn abort longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) preset_abort_o |-> desc_rst_o)
  else $error("presetn abort outside the combined reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   desc_rst_o |-> !abort_cmd_o && !fir_reload_o)
  else $error("command pulse in the combined reset");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) desc_wpeer_rst |-> desc_wrst)
  else $error("channel reset seen without the combined reset");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) abort_launch |-> !abort_busy)
  else $error("abort mark moved while in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_edge_q[CmdAbort] |-> !(cmd_sync[CmdAbort] ^ cmd_prev_q[CmdAbort]))
  else $error("abort mark taken again before its command");

  assert property (@(posedge pclk_i) disable iff (!prst_ni)
                   DescLevelWidth'(push_count_q) == desc_wptr)
  else $error("write position apart from the FIFO pointer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   DescLevelWidth'(head_position) == desc_rptr)
  else $error("read position apart from the FIFO pointer");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
