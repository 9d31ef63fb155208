// =============================================================================
// rfl_framer.sv : sync-mark search and sector framing
// =============================================================================

module rfl_framer
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic             [   Cfg.lanes-1:0][LlrWidth-1:0] llr_i,
    input  rfl_side_t                                         side_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the format fields of the configuration are used here
    input  rfl_run_cfg_t                                      cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                              frag_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // restart is resolved by the sequencer before the queue
    input  rfl_desc_t                                         frag_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                              frag_pop_o,
    input  logic                                              abort_i,
    output logic                                              frag_done_o,
    output rfl_frag_status_e                                  frag_status_o,
    output logic                                              sync_found_o,
    output logic             [SyncErrWidth-1:0]               sync_errs_o,
    output logic                                              ob_valid_o,
    output rfl_ob_ctl_t                                       ob_ctl_o,
    output logic             [   Cfg.lanes-1:0][LlrWidth-1:0] ob_data_o
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneIndexWidth = unsigned'($clog2(Lanes));
  localparam int unsigned FragBeatsWidth = FragBitsWidth - LaneIndexWidth;
  localparam int unsigned WordCountWidth = BitCountWidth - LaneIndexWidth + 1;

  localparam logic [SyncErrWidth-1:0] DistanceMax = '1;

  typedef enum logic [1:0] {
    StIdle = 2'd0,
    StSync = 2'd1,
    StData = 2'd2,
    StPad  = 2'd3
  } state_e;

  typedef logic [Lanes-1:0][LlrWidth-1:0] word_t;

  // ===========================================================================
  // Stage 1: input word and sync distances
  // ===========================================================================

  logic                                    word_valid_q;
  word_t                                   word_q;
  // verilator lint_off UNUSEDSIGNAL
  // The acquisition bits of the sideband end at the framer
  rfl_side_t                               word_side_q;
  // verilator lint_on UNUSEDSIGNAL
  logic      [Lanes-1:0]                   hard;
  logic      [Lanes-1:0][SyncErrWidth-1:0] distance;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      hard[i] = llr_i[i][LlrWidth-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_q       <= '0;
      word_side_q  <= '0;
    end else begin
      word_valid_q <= valid_i;
      if (valid_i) begin
        word_q      <= llr_i;
        word_side_q <= side_i;
      end
    end
  end

  rfl_framer_sync #(
      .Cfg(Cfg)
  ) u_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .hard_i    (hard),
      .pattern_i (cfg_i.sync_pattern),
      .length_i  (cfg_i.sync_len),
      .distance_o(distance)
  );

  // ===========================================================================
  // Stage 2 declarations
  // ===========================================================================

  state_e                                 state_q;
  state_e                                 state_d;
  logic             [ FragBeatsWidth-1:0] frag_beats_q;
  logic             [ FragBeatsWidth-1:0] frag_beats_d;
  logic                                   frag_last_q;
  logic                                   frag_last_d;
  logic             [ FragBeatsWidth-1:0] beats_left_q;
  logic             [ FragBeatsWidth-1:0] beats_left_d;
  logic             [ WordCountWidth-1:0] word_count_q;
  logic             [ WordCountWidth-1:0] word_count_d;
  logic             [ LaneIndexWidth-1:0] mark_lane_q;
  logic             [ LaneIndexWidth-1:0] mark_lane_d;
  word_t                                  previous_q;
  logic                                   previous_ta_q;
  logic                                   read_open_q;
  logic                                   read_open_d;
  logic             [SectorBitsWidth-1:0] sector_left_q;
  logic             [SectorBitsWidth-1:0] sector_left_d;
  logic                                   sector_ta_q;
  logic                                   sector_ta_d;
  logic                                   close_pending_q;
  logic                                   close_pending_d;

  logic                                   op_valid_d;
  rfl_ob_ctl_t                            op_ctl_d;
  logic                                   done_d;
  rfl_frag_status_e                       status_d;
  logic                                   found_d;

  logic                                   word_rg;
  logic                                   word_rise;
  logic                                   word_fall;
  logic                                   start;
  logic                                   search;
  logic                                   beat;
  logic                                   drop;
  logic                                   abort_end;
  logic                                   start_first;
  state_e                                 boundary_state;
  logic                                   fail;
  rfl_frag_status_e                       fail_status;
  logic                                   end_read;

  // ===========================================================================
  // Format values
  // ===========================================================================

  logic             [SectorBitsWidth-1:0] len_beats;
  logic             [ WordCountWidth-1:0] win_start_word;
  logic             [ WordCountWidth-1:0] win_end_word;
  logic             [ WordCountWidth-1:0] win_last_word;
  logic             [ LaneIndexWidth-1:0] win_start_lane;
  logic             [ LaneIndexWidth-1:0] win_end_lane;
  logic             [  BitCountWidth-1:0] win_last_bit;

  assign len_beats      = cfg_i.sector_bits >> LaneIndexWidth;
  assign win_start_word = WordCountWidth'(cfg_i.sync_win_start >> LaneIndexWidth);
  assign win_start_lane = cfg_i.sync_win_start[LaneIndexWidth-1:0];
  assign win_end_word   = WordCountWidth'(cfg_i.sync_win_end >> LaneIndexWidth);
  assign win_end_lane   = cfg_i.sync_win_end[LaneIndexWidth-1:0];
  assign win_last_bit   = cfg_i.sync_win_end - 1'b1;
  assign win_last_word  = WordCountWidth'(win_last_bit >> LaneIndexWidth);

  // ===========================================================================
  // Sync match in the window
  // ===========================================================================

  logic [WordCountWidth-1:0] word_index;
  logic [         Lanes-1:0] match;
  logic                      found;
  logic [LaneIndexWidth-1:0] found_lane;
  logic [  SyncErrWidth-1:0] found_errs;
  logic                      window_over;

  assign word_index = start ? '0 : word_count_q;

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      logic after_start;
      logic before_end;
      after_start = (word_index > win_start_word) ||
          ((word_index == win_start_word) && (LaneIndexWidth'(j) >= win_start_lane));
      before_end = (word_index < win_end_word) ||
          ((word_index == win_end_word) && (LaneIndexWidth'(j) < win_end_lane));
      match[j] = after_start && before_end && (distance[j] != DistanceMax) &&
          (distance[j] <= cfg_i.sync_tol);
    end
  end

  // Earliest lane wins
  always_comb begin
    found      = 1'b0;
    found_lane = '0;
    found_errs = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (match[j] && !found) begin
        found      = 1'b1;
        found_lane = LaneIndexWidth'(j);
        found_errs = distance[j];
      end
    end
  end

  // The timeout is never taken on the rise word, so a read closed at that word
  // cannot meet a second operation in the same clock.
  assign window_over = !start && (word_index >= win_last_word);

  // ===========================================================================
  // Aligner
  // ===========================================================================

  word_t             beat_data;
  logic  [Lanes-1:0] beat_erase;
  logic              beat_ta;

  rfl_framer_align #(
      .Cfg(Cfg)
  ) u_align (
      .previous_i    (previous_q),
      .previous_ta_i (previous_ta_q),
      .current_i     (word_q),
      .current_ta_i  (word_side_q.ta),
      .mark_lane_i   (mark_lane_q),
      .erase_enable_i(cfg_i.ta_erase),
      .beat_o        (beat_data),
      .erase_o       (beat_erase),
      .ta_o          (beat_ta)
  );

  // ===========================================================================
  // Fragment and sector control
  // ===========================================================================

  assign word_rg   = word_valid_q && word_side_q.rg;
  assign word_rise = word_valid_q && word_side_q.rise;
  assign word_fall = word_valid_q && !word_side_q.rg;

  // Fragment boundaries
  always_comb begin
    frag_pop_o     = 1'b0;
    start          = 1'b0;
    search         = 1'b0;
    beat           = 1'b0;
    drop           = 1'b0;
    abort_end      = 1'b0;
    boundary_state = state_q;

    if (abort_i) begin
      abort_end  = read_open_q;
      frag_pop_o = word_rise && frag_valid_i;
      if (word_fall) begin
        boundary_state = StIdle;
      end else if (word_rise || (state_q == StSync) || (state_q == StData)) begin
        boundary_state = StPad;
      end
    end else begin
      case (state_q)
        StIdle, StPad: begin
          if (word_rise) begin
            frag_pop_o     = frag_valid_i;
            boundary_state = StPad;
            if (frag_valid_i && (frag_i.frag_bits != '0)) begin
              start = frag_i.first || read_open_q;
            end
          end else if (word_fall) begin
            boundary_state = StIdle;
          end
        end
        default: begin
          // A rise inside a fragment takes the new entry and ignores it
          if (word_fall || word_rise) begin
            drop           = 1'b1;
            frag_pop_o     = word_rise && frag_valid_i;
            boundary_state = word_fall ? StIdle : StPad;
          end else if (word_rg) begin
            search = (state_q == StSync);
            beat   = (state_q == StData);
          end
        end
      endcase
    end
  end

  assign start_first = start && frag_i.first;

  // Sector position of a beat
  logic sos;
  logic eos;
  logic ta_now;

  assign sos = (sector_left_q == '0);
  assign eos = sos ? (len_beats == SectorBitsWidth'(1'b1)) :
      (sector_left_q == SectorBitsWidth'(1'b1));
  assign ta_now = (!sos && sector_ta_q) || beat_ta;

  // Search outcome, sector counting and the operation of the clock
  always_comb begin
    state_d            = boundary_state;
    frag_beats_d       = frag_beats_q;
    frag_last_d        = frag_last_q;
    beats_left_d       = beats_left_q;
    word_count_d       = word_count_q;
    mark_lane_d        = mark_lane_q;
    read_open_d        = read_open_q;
    sector_left_d      = sector_left_q;
    sector_ta_d        = sector_ta_q;
    close_pending_d    = 1'b0;

    op_valid_d         = 1'b0;
    op_ctl_d           = '0;
    op_ctl_d.kind      = ObBeat;
    op_ctl_d.len_beats = len_beats;
    done_d             = 1'b0;
    status_d           = FragOk;
    found_d            = 1'b0;

    fail               = drop;
    fail_status        = drop ? FragRgDrop : FragOk;
    end_read           = abort_end || (start_first && read_open_q);

    // New fragment
    if (start) begin
      state_d      = StSync;
      frag_beats_d = frag_i.frag_bits[FragBitsWidth-1:LaneIndexWidth];
      frag_last_d  = frag_i.last;
    end

    // Sync search
    if (search || start) begin
      word_count_d = word_index[WordCountWidth-1] ? word_index : word_index + 1'b1;
      if (found) begin
        found_d      = 1'b1;
        state_d      = StData;
        mark_lane_d  = found_lane;
        beats_left_d = frag_beats_d;
      end else if (window_over) begin
        fail        = 1'b1;
        fail_status = FragSyncTimeout;
      end
    end

    // Failed fragment
    if (fail) begin
      done_d   = 1'b1;
      status_d = fail_status;
      end_read = read_open_q;
      if (fail_status == FragSyncTimeout) begin
        state_d = StPad;
      end
    end

    // End of an open read as aborted
    if (end_read) begin
      op_valid_d        = 1'b1;
      op_ctl_d.kind     = (sector_left_q != '0) ? ObClose : ObEnd;
      op_ctl_d.trunc    = (sector_left_q != '0);
      op_ctl_d.ta       = (sector_left_q != '0) && sector_ta_q;
      op_ctl_d.read_end = 1'b1;
      op_ctl_d.aborted  = 1'b1;
      read_open_d       = 1'b0;
      sector_left_d     = '0;
      sector_ta_d       = 1'b0;
    end

    // A first fragment opens a read after closing any read left open
    if (start_first) begin
      read_open_d   = 1'b1;
      sector_left_d = '0;
      sector_ta_d   = 1'b0;
    end

    // Data beat
    if (beat) begin
      op_valid_d = 1'b1;
      op_ctl_d.sos = sos;
      op_ctl_d.eos = eos;
      op_ctl_d.ta = eos && ta_now;

      sector_left_d = sos ? len_beats - 1'b1 : sector_left_q - 1'b1;
      sector_ta_d = !eos && ta_now;
      beats_left_d = beats_left_q - 1'b1;

      if (beats_left_q == FragBeatsWidth'(1'b1)) begin
        done_d  = 1'b1;
        state_d = StPad;
        if (frag_last_q) begin
          read_open_d = 1'b0;
          if (eos) begin
            op_ctl_d.read_end = 1'b1;
          end else begin
            close_pending_d = 1'b1;
          end
        end
      end
    end

    // Close a read whose data ended inside a sector
    if (close_pending_q) begin
      op_valid_d         = 1'b1;
      op_ctl_d           = '0;
      op_ctl_d.kind      = ObClose;
      op_ctl_d.len_beats = len_beats;
      op_ctl_d.trunc     = 1'b1;
      op_ctl_d.ta        = sector_ta_q;
      op_ctl_d.read_end  = 1'b1;
      sector_left_d      = '0;
      sector_ta_d        = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      frag_beats_q    <= '0;
      frag_last_q     <= 1'b0;
      beats_left_q    <= '0;
      word_count_q    <= '0;
      mark_lane_q     <= '0;
      previous_q      <= '0;
      previous_ta_q   <= 1'b0;
      read_open_q     <= 1'b0;
      sector_left_q   <= '0;
      sector_ta_q     <= 1'b0;
      close_pending_q <= 1'b0;
    end else begin
      state_q         <= state_d;
      frag_beats_q    <= frag_beats_d;
      frag_last_q     <= frag_last_d;
      beats_left_q    <= beats_left_d;
      word_count_q    <= word_count_d;
      mark_lane_q     <= mark_lane_d;
      read_open_q     <= read_open_d;
      sector_left_q   <= sector_left_d;
      sector_ta_q     <= sector_ta_d;
      close_pending_q <= close_pending_d;
      if (search || start || beat) begin
        previous_q    <= word_q;
        previous_ta_q <= word_side_q.ta;
      end
    end
  end

  // ===========================================================================
  // Stage 2 registers
  // ===========================================================================

  logic                    op_valid_q;
  rfl_ob_ctl_t             op_ctl_q;
  word_t                   op_data_q;
  logic        [Lanes-1:0] op_erase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q    <= 1'b0;
      op_ctl_q      <= '0;
      op_data_q     <= '0;
      op_erase_q    <= '0;
      frag_done_o   <= 1'b0;
      frag_status_o <= FragOk;
      sync_found_o  <= 1'b0;
      sync_errs_o   <= '0;
    end else begin
      op_valid_q    <= op_valid_d;
      op_ctl_q      <= op_ctl_d;
      op_data_q     <= beat_data;
      op_erase_q    <= beat ? beat_erase : '1;
      frag_done_o   <= done_d;
      frag_status_o <= status_d;
      sync_found_o  <= found_d;
      if (found_d) begin
        sync_errs_o <= found_errs;
      end
    end
  end

  // ===========================================================================
  // Stage 3: erasure and output
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ob_valid_o <= 1'b0;
      ob_ctl_o   <= '0;
      ob_data_o  <= '0;
    end else begin
      ob_valid_o <= op_valid_q;
      ob_ctl_o   <= op_ctl_q;
      for (int unsigned i = 0; i < Lanes; i++) begin
        ob_data_o[i] <= op_erase_q[i] ? '0 : op_data_q[i];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the disable clauses below only, never by logic.

  // One operation per clock
  property p_one_operation;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {beat, end_read, close_pending_q}
    );
  endproperty
  assert property (p_one_operation);

  // A fragment reports its end once, and fragments are at least two words apart
  property p_done_pulse;
    @(posedge clk_i) disable iff (!rst_ni) frag_done_o |=> !frag_done_o;
  endproperty
  assert property (p_done_pulse);

  property p_rise_has_entry;
    @(posedge clk_i) disable iff (!rst_ni) word_rise |-> frag_valid_i;
  endproperty
  assert property (p_rise_has_entry);

  property p_rise_outside_fragment;
    @(posedge clk_i) disable iff (!rst_ni)
        word_rise |-> (state_q == StIdle) || (state_q == StPad) || abort_i;
  endproperty
  assert property (p_rise_outside_fragment);

  property p_pending_close_alone;
    @(posedge clk_i) disable iff (!rst_ni)
        close_pending_q |-> !read_open_q && !beat && !start && !fail;
  endproperty
  assert property (p_pending_close_alone);

  property p_beat_inside_read;
    @(posedge clk_i) disable iff (!rst_ni) beat |-> read_open_q && (beats_left_q != '0);
  endproperty
  assert property (p_beat_inside_read);

  property p_close_flags;
    @(posedge clk_i) disable iff (!rst_ni)
        ob_valid_o && ob_ctl_o.kind == ObClose |-> ob_ctl_o.trunc && ob_ctl_o.read_end;
  endproperty
  assert property (p_close_flags);

  property p_data_zero_off_beat;
    @(posedge clk_i) disable iff (!rst_ni)
        ob_valid_o && ob_ctl_o.kind != ObBeat |-> ob_data_o == '0;
  endproperty
  assert property (p_data_zero_off_beat);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
