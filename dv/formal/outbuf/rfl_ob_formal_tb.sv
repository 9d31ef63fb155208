// =============================================================================
// rfl_ob_formal_tb.sv : random framer and sink for the property wrapper
// =============================================================================

module rfl_ob_formal_tb;
  import rfl_pkg::*;

  parameter int unsigned Lanes = 4;
  parameter int unsigned SectorBits = 16;
  parameter int unsigned QueueDepth = 2;
  parameter int unsigned SectorsMax = 6;
  parameter int unsigned ReadsWaiting = 4;
  parameter int unsigned Cycles = 20000;

  localparam int unsigned SectorBeatsMax = SectorBits / Lanes;
  localparam int unsigned LengthMin = 2;
  localparam int unsigned LengthChoices = SectorBeatsMax - LengthMin + 1;
  localparam int unsigned LenWidth = $clog2(SectorBeatsMax + 1);
  localparam int unsigned SectorCntWidth = $clog2(SectorsMax + 1);
  localparam int unsigned EndCntWidth = $clog2(ReadsWaiting + 1);
  localparam int unsigned FifoCapacity = 2 * SectorBeatsMax;

  typedef logic [Lanes-1:0][LlrWidth-1:0] beat_t;

  logic                                           clk;
  logic                                           rst_n;
  logic                                           ob_valid;
  rfl_ob_ctl_t                                    ob_ctl;
  logic        [         Lanes-1:0][LlrWidth-1:0] ob_data;
  logic                                           tready;
  logic                                           pick_beat;
  logic                                           pick_sector;
  logic                                           pick_end;
  logic                                           open;
  logic        [      LenWidth-1:0]               written;
  logic        [      LenWidth-1:0]               last_len;
  logic                                           have_len;
  logic        [SectorCntWidth-1:0]               outstanding;
  logic                                           read_open;
  logic        [   EndCntWidth-1:0]               ends;

  rfl_ob_formal #(
      .Lanes       (Lanes),
      .SectorBits  (SectorBits),
      .LengthMin   (LengthMin),
      .QueueDepth  (QueueDepth),
      .SectorsMax  (SectorsMax),
      .ReadsWaiting(ReadsWaiting)
  ) u_formal (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ob_valid_i   (ob_valid),
      .ob_ctl_i     (ob_ctl),
      .ob_data_i    (ob_data),
      .tready_i     (tready),
      .pick_beat_i  (pick_beat),
      .pick_sector_i(pick_sector),
      .pick_end_i   (pick_end),
      .open_o       (open),
      .written_o    (written),
      .last_len_o   (last_len),
      .have_len_o   (have_len),
      .outstanding_o(outstanding),
      .read_open_o  (read_open),
      .ends_o       (ends)
  );

  logic                           fifo_push;
  logic [Lanes-1:0][LlrWidth-1:0] fifo_data;
  logic                           fifo_pop;
  logic                           fifo_pick;

  rfl_ob_data_formal #(
      .Lanes     (Lanes),
      .SectorBits(SectorBits)
  ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_i     (fifo_push),
      .push_data_i(fifo_data),
      .pop_i      (fifo_pop),
      .pick_i     (fifo_pick)
  );

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Framer
  // ===========================================================================

  int unsigned write_rate;
  int unsigned ready_rate;
  bit          read_room;
  bit          read_end;
  bit          abort;

  task automatic drive_idle();
    ob_valid = 1'b0;
    ob_ctl   = '0;
    ob_data  = '0;
  endtask

  task automatic drive_op();
    drive_idle();
    ob_data   = beat_t'({$urandom(), $urandom()});
    read_room = read_open || (ends != EndCntWidth'(ReadsWaiting));
    if ((($urandom() % 100) >= write_rate) || !read_room) begin
      return;
    end

    if (open) begin
      read_end = ($urandom() % 3) == 0;
      if (($urandom() % (u_formal.first_refused_q ? 3 : 12)) == 0) begin
        abort           = read_end && (($urandom() % 2) == 0);
        ob_valid        = 1'b1;
        ob_ctl.kind     = ObClose;
        ob_ctl.read_end = read_end;
        ob_ctl.aborted  = abort;
        ob_ctl.trunc    = read_end && (abort || (($urandom() % 2) == 0));
        ob_ctl.ta       = ($urandom() % 4) == 0;
      end else begin
        ob_valid = 1'b1;
        ob_ctl.kind = ObBeat;
        ob_ctl.eos = (written + 1'b1) == last_len;
        if (ob_ctl.eos) begin
          ob_ctl.read_end = read_end;
          ob_ctl.ta       = ($urandom() % 4) == 0;
        end
      end
    end else if (($urandom() % 10) == 0) begin
      ob_valid       = 1'b1;
      ob_ctl.kind    = ObEnd;
      ob_ctl.aborted = ($urandom() % 2) == 0;
    end else if (outstanding != SectorCntWidth'(SectorsMax)) begin
      ob_valid         = 1'b1;
      ob_ctl.kind      = ObBeat;
      ob_ctl.sos       = 1'b1;
      ob_ctl.len_beats = SectorBitsWidth'(last_len);
      if (!have_len || (!read_open && (($urandom() % 3) == 0))) begin
        ob_ctl.len_beats = SectorBitsWidth'(LengthMin + $urandom() % LengthChoices);
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned beats_checked;
  int unsigned zero_checked;
  int unsigned sectors_checked;
  int unsigned overflow_sectors;
  int unsigned trunc_sectors;
  int unsigned ta_sectors;
  int unsigned ends_checked;
  int unsigned aborted_ends;
  int unsigned fifo_checked;
  int unsigned end_records_full;
  int unsigned spill_entries;
  int unsigned run_truncs;

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n       = 1'b0;
    tready      = 1'b0;
    pick_beat   = 1'b0;
    pick_sector = 1'b0;
    pick_end    = 1'b0;
    fifo_push   = 1'b0;
    fifo_data   = '0;
    fifo_pop    = 1'b0;
    fifo_pick   = 1'b0;
    write_rate  = 80;
    ready_rate  = 50;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if ((cycle % 200) == 0) begin
        write_rate = 20 + $urandom() % 81;
        ready_rate = ($urandom() % 4 == 0) ? 100 : $urandom() % 101;
      end
      drive_op();
      tready      = ($urandom() % 100) < ready_rate;
      fifo_push   = (u_fifo.level != FifoCapacity) && (($urandom() % 100) < write_rate);
      fifo_data   = beat_t'({$urandom(), $urandom()});
      fifo_pop    = u_fifo.avail && (($urandom() % 100) < ready_rate);
      fifo_pick   = ($urandom() % 3) == 0;
      pick_beat   = ($urandom() % 3) == 0;
      pick_sector = ($urandom() % 3) == 0;
      pick_end    = ($urandom() % 2) == 0;
      @(negedge clk);
    end

    $display("beats %0d (refused %0d)", beats_checked, zero_checked);
    $display("sectors %0d (overflow %0d, trunc %0d, ta %0d)", sectors_checked, overflow_sectors,
             trunc_sectors, ta_sectors);
    $display("ends %0d (aborted %0d), FIFO beats %0d", ends_checked, aborted_ends, fifo_checked);
    $display("end records full %0d, spill entries %0d, truncated run sectors %0d",
             end_records_full, spill_entries, run_truncs);
    if ((beats_checked == 0) || (zero_checked == 0) || (overflow_sectors == 0) ||
        (trunc_sectors == 0) || (ta_sectors == 0) || (aborted_ends == 0) ||
        (ends_checked == aborted_ends) || (fifo_checked == 0) || (end_records_full == 0) ||
        (spill_entries == 0) || (run_truncs == 0)) begin
      $fatal(1, "a tracked case was never reached");
    end
    $display("PASS");
    $finish;
  end

  // ===========================================================================
  // Coverage of the trackers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_checked    <= 0;
      zero_checked     <= 0;
      sectors_checked  <= 0;
      overflow_sectors <= 0;
      trunc_sectors    <= 0;
      ta_sectors       <= 0;
      ends_checked     <= 0;
      aborted_ends     <= 0;
      fifo_checked     <= 0;
      end_records_full <= 0;
      spill_entries    <= 0;
      run_truncs       <= 0;
    end else begin
      fifo_checked <= fifo_checked + int'(u_fifo.hit);
      end_records_full <= end_records_full + int'(u_formal.u_outbuf.end_full);
      spill_entries <= spill_entries +
          int'(u_formal.u_outbuf.empty_alloc && u_formal.u_outbuf.queue_full);
      run_truncs <= run_truncs + int'(u_formal.u_outbuf.issue_tlast && !u_formal.u_outbuf.own &&
          u_formal.u_outbuf.run_trunc);
      if (u_formal.beat_hit) begin
        beats_checked <= beats_checked + 1;
        zero_checked  <= zero_checked + int'(!u_formal.beat_accepted_q);
      end
      if (u_formal.sector_on_port && u_formal.axis_req.tlast) begin
        sectors_checked  <= sectors_checked + 1;
        overflow_sectors <= overflow_sectors + int'(u_formal.sector_refused_q);
        trunc_sectors    <= trunc_sectors + int'(u_formal.sector_trunc_q);
        ta_sectors       <= ta_sectors + int'(u_formal.sector_ta_q);
      end
      if (u_formal.end_turn && u_formal.read_end) begin
        ends_checked <= ends_checked + 1;
        aborted_ends <= aborted_ends + int'(u_formal.end_aborted_q);
      end
    end
  end

endmodule
