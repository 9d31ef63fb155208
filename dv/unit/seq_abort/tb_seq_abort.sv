// =============================================================================
// tb_seq_abort.sv : register block and sequencer abort testbench
// =============================================================================

module tb_seq_abort;
  import rfl_pkg::*;
  import rfl_reg_pkg::*;

  parameter int unsigned MaxDelay = 12;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam rfl_cfg_t Cfg = RflCfgDefault;
  localparam int unsigned ClkPs = 2500;
  localparam int unsigned FlushClocks = 300;
  localparam int unsigned GapWords = 300;
  localparam int unsigned PhaseSteps = 8;
  localparam int unsigned WaitingCounts[2] = '{1, 4};
  localparam int unsigned LocalKinds = 2;
  localparam int unsigned LocalRiseLast = 6;
  localparam int unsigned MeetPhases = 4;

  // verilog_format: off
  localparam logic [FragBitsWidth-1:0] WaitBits    = 24'd800;
  localparam logic [FragBitsWidth-1:0] BetweenBits = 24'd2400;
  localparam logic [FragBitsWidth-1:0] RestartBits = 24'd1600;
  localparam logic [FragBitsWidth-1:0] ReadBits    = 24'd3200;
  // verilog_format: on

  // ===========================================================================
  // Clocks, resets and DUT
  // ===========================================================================

  logic                                                clk;
  logic                                                pclk;
  logic                                                rst_n;
  logic                                                prst_n;
  rfl_apb_req_t                                        apb_req;
  rfl_apb_rsp_t                                        apb_rsp;
  logic                                                irq;
  logic                                                desc_valid;
  rfl_desc_t                                           desc;
  logic                                                desc_pop;
  logic                                                desc_flush;
  logic                                                desc_rst;
  logic             [DescLevelWidth-1:0]               desc_count;
  logic                                                enable;
  logic                                                abort_cmd;
  logic             [DescLevelWidth-1:0]               abort_count;
  logic                                                fir_reload;
  logic                                                preset_abort;
  rfl_run_cfg_t                                        cfg_regs;
  rfl_run_cfg_t                                        cfg;
  rfl_seq_side_t                                       side;
  logic                                                rd_gate;
  logic                                                read_end;
  logic                                                frag_done;
  rfl_frag_status_e                                    frag_status;
  logic                                                rate_err;
  logic                                                frag_valid;
  rfl_desc_t                                           frag;
  logic                                                seq_abort;
  rfl_event_t                                          seq_events;
  logic             [ReadCountWidth-1:0]               reads_finished;
  logic                                                busy;
  logic             [       MaxTaps-1:0][TapWidth-1:0] taps;

  initial begin
    clk = 1'b0;
    forever #(ClkPs / 2) clk = ~clk;
  end

  // The pclk period comes from +pclk_ps, so one build runs every ratio
  int unsigned pclk_ps;

  initial begin
    if (!$value$plusargs("pclk_ps=%d", pclk_ps)) $fatal(1, "+pclk_ps=<period> is required");
    pclk = 1'b0;
    #(317);
    forever begin
      #(pclk_ps / 2) pclk = 1'b1;
      #(pclk_ps - pclk_ps / 2) pclk = 1'b0;
    end
  end

  assign taps = '0;

  rfl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .pclk_i          (pclk),
      .prst_ni         (prst_n),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .irq_o           (irq),
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .desc_valid_o    (desc_valid),
      .desc_o          (desc),
      .desc_pop_i      (desc_pop),
      .desc_flush_i    (desc_flush),
      .desc_rst_o      (desc_rst),
      .desc_count_o    (desc_count),
      .enable_o        (enable),
      .abort_cmd_o     (abort_cmd),
      .abort_count_o   (abort_count),
      .fir_reload_o    (fir_reload),
      .preset_abort_o  (preset_abort),
      .cfg_o           (cfg_regs),
      .event_i         (seq_events),
      .sector_stat_i   ('0),
      .busy_i          (busy),
      .lock_i          (1'b0),
      .sync_errs_i     ('0),
      .reads_finished_i(reads_finished),
      .taps_i          (taps)
  );

  // The framer stand-in pops every in-flight entry as soon as it shows
  rfl_sequencer #(
      .Cfg(Cfg)
  ) u_sequencer (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .rd_gate_i         (rd_gate),
      .enable_i          (enable),
      .abort_cmd_i       (abort_cmd),
      .abort_count_i     (abort_count),
      .preset_abort_i    (preset_abort),
      .desc_rst_i        (desc_rst),
      .desc_valid_i      (desc_valid),
      .desc_count_i      (desc_count),
      .desc_i            (desc),
      .desc_pop_o        (desc_pop),
      .desc_flush_o      (desc_flush),
      .cfg_regs_i        (cfg_regs),
      .cfg_o             (cfg),
      .side_o            (side),
      .frag_valid_o      (frag_valid),
      .frag_o            (frag),
      .frag_pop_i        (frag_valid),
      .frag_done_i       (frag_done),
      .frag_status_i     (frag_status),
      .abort_o           (seq_abort),
      .rate_err_i        (rate_err),
      .read_end_i        (read_end),
      .read_end_aborted_i(1'b0),
      .event_o           (seq_events),
      .reads_finished_o  (reads_finished),
      .busy_o            (busy)
  );

  // ===========================================================================
  // Monitor
  // ===========================================================================

  rfl_desc_t taken             [$];
  int        no_descs;
  int        accepted_rises;
  int        discards;
  int        errors;
  int        report_hits;
  int        abort_clock_rises;

  always @(posedge clk) begin
    if (rst_n && frag_valid && frag.frag_bits != '0) begin
      taken.push_back(frag);
    end
    if (rst_n && seq_events.no_desc) no_descs++;
    if (rst_n && side.rise) accepted_rises++;
    if (rst_n && seq_events.discard) discards++;
    if (rst_n && u_sequencer.rise && abort_cmd) abort_clock_rises++;
  end

  // ===========================================================================
  // APB and stimulus
  // ===========================================================================

  function automatic logic [ApbDataWidth-1:0] desc_word(logic [FragBitsWidth-1:0] bits, logic first,
                                                        logic last, logic restart);
    logic [ApbDataWidth-1:0] word;
    word                                     = '0;
    word[DescFragBitsLsb+:DescFragBitsWidth] = bits;
    word[DescFirstLsb]                       = first;
    word[DescLastLsb]                        = last;
    word[DescRestartLsb]                     = restart;
    return word;
  endfunction

  // The simulator can order the closing nonblocking writes of one access after
  // the opening ones of the next access in the same time step, which drops
  // that access. An access that follows another at once therefore starts
  // half a pclk cycle later, which still gives the same setup edge.
  time access_end;

  task automatic apb_write(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
    if (access_end == $time) @(negedge pclk);
    apb_req.paddr   <= addr;
    apb_req.pwrite  <= 1'b1;
    apb_req.pwdata  <= data;
    apb_req.pstrb   <= '1;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge pclk);
    apb_req.penable <= 1'b1;
    @(posedge pclk);
    access_end = $time;
    if (apb_rsp.pslverr) begin
      $error("write of 0x%08h to 0x%03h refused", data, addr);
      errors++;
    end
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic apb_read(logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data);
    if (access_end == $time) @(negedge pclk);
    apb_req.paddr   <= addr;
    apb_req.pwrite  <= 1'b0;
    apb_req.pstrb   <= '0;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge pclk);
    apb_req.penable <= 1'b1;
    @(posedge pclk);
    data = apb_rsp.prdata;
    access_end = $time;
    if (apb_rsp.pslverr) begin
      $error("read of 0x%03h refused", addr);
      errors++;
    end
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic push(logic [FragBitsWidth-1:0] bits, logic first, logic last, logic restart);
    apb_write(RegDescPush, desc_word(bits, first, last, restart));
  endtask

  task automatic abort_write();
    apb_write(RegCtrl, (1 << CtrlEnableLsb) | (1 << CtrlAbortLsb));
  endtask

  task automatic pclk_wait(int unsigned cycles);
    repeat (cycles) @(posedge pclk);
  endtask

  task automatic clk_wait(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic fragment();
    @(posedge clk);
    rd_gate <= 1'b1;
    clk_wait(24);
    rd_gate <= 1'b0;
    clk_wait(24);
  endtask

  // Gate high from the clk edge after the current one, so that edge samples it
  task automatic fragment_now();
    rd_gate <= 1'b1;
    clk_wait(24);
    rd_gate <= 1'b0;
    clk_wait(24);
  endtask

  task automatic end_read();
    @(posedge clk);
    read_end <= 1'b1;
    @(posedge clk);
    read_end <= 1'b0;
  endtask

  // Status and events once a snapshot has carried them to pclk
  task automatic settle();
    clk_wait(40);
    pclk_wait(20);
  endtask

  task automatic expect_bit(string name, logic [ApbAddrWidth-1:0] addr, int unsigned bit_index,
                            logic expected);
    logic [ApbDataWidth-1:0] word;
    apb_read(addr, word);
    if (word[bit_index] !== expected) begin
      $error("%s: bit %0d of 0x%03h is %b, %b expected", name, bit_index, addr, word[bit_index],
             expected);
      errors++;
    end
  endtask

  task automatic expect_level(string name, int unsigned expected);
    logic [ApbDataWidth-1:0] word;
    apb_read(RegDescLevel, word);
    if (word != ApbDataWidth'(expected)) begin
      $error("%s: DESC_LEVEL %0d, %0d expected", name, word, expected);
      errors++;
    end
  endtask

  task automatic expect_counts(string name, int unsigned fragments, int unsigned nodesc_events);
    if (taken.size() != fragments || no_descs != nodesc_events || discards != 0) begin
      $error("%s: %0d fragments accepted, %0d NO_DESC, %0d DISCARD, %0d, %0d and 0 expected", name,
             taken.size(), no_descs, discards, fragments, nodesc_events);
      errors++;
    end
  endtask

  // Both domains from reset, channel enabled, the descriptor FIFO idle
  task automatic restart_all();
    rst_n  = 1'b0;
    prst_n = 1'b0;
    clk_wait(4);
    @(posedge pclk);
    prst_n <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    clk_wait(40);
    pclk_wait(40);
    apb_write(RegCtrl, 1 << CtrlEnableLsb);
    clk_wait(8);
    taken.delete();
    no_descs = 0;
    accepted_rises = 0;
    discards = 0;
  endtask

  task automatic expect_taken(string name, int unsigned delay, rfl_desc_t expected[$],
                              int unsigned flushed_discards);
    if (taken.size() != expected.size()) begin
      $error("%s, delay %0d: %0d fragments accepted, %0d expected", name, delay, taken.size(),
             expected.size());
      errors++;
    end else begin
      foreach (expected[i]) begin
        if (taken[i] != expected[i]) begin
          $error("%s, delay %0d: fragment %0d took %0d bits, %0d expected", name, delay, i,
                 taken[i].frag_bits, expected[i].frag_bits);
          errors++;
        end
      end
    end
    if (no_descs != 0) begin
      $error("%s, delay %0d: %0d NO_DESC events", name, delay, no_descs);
      errors++;
    end
    if (discards != flushed_discards) begin
      $error("%s, delay %0d: %0d DISCARD events, %0d expected", name, delay, discards,
             flushed_discards);
      errors++;
    end
  endtask

  function automatic rfl_desc_t make_desc(logic [FragBitsWidth-1:0] bits, logic first, logic last,
                                          logic restart);
    rfl_desc_t value;
    value.frag_bits = bits;
    value.first     = first;
    value.last      = last;
    value.restart   = restart;
    return value;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  // A waiting descriptor, CTRL.ABORT, and a restart read pushed after it
  task automatic case_abort_push(int unsigned delay);
    rfl_desc_t expected[$];
    restart_all();
    push(WaitBits, 1'b1, 1'b0, 1'b0);
    clk_wait(40);
    abort_write();
    pclk_wait(delay);
    push(RestartBits, 1'b1, 1'b1, 1'b1);
    clk_wait(FlushClocks);
    fragment();
    expected.push_back(make_desc(RestartBits, 1'b1, 1'b1, 1'b1));
    expect_taken("abort then push", delay, expected, 0);
  endtask

  // Two ABORT writes with a descriptor between them, then a restart read
  task automatic case_abort_twice(int unsigned delay);
    rfl_desc_t expected[$];
    restart_all();
    push(WaitBits, 1'b1, 1'b0, 1'b0);
    clk_wait(40);
    abort_write();
    pclk_wait(delay);
    push(BetweenBits, 1'b1, 1'b1, 1'b0);
    abort_write();
    push(RestartBits, 1'b1, 1'b1, 1'b1);
    clk_wait(FlushClocks);
    fragment();
    expected.push_back(make_desc(RestartBits, 1'b1, 1'b1, 1'b1));
    expect_taken("two aborts", delay, expected, 0);
  endtask

  // A descriptor pushed just before CTRL.ABORT is flushed even if it is not
  // yet visible to the channel when the abort arrives
  task automatic case_push_abort(int unsigned delay);
    rfl_desc_t expected[$];
    restart_all();
    push(WaitBits, 1'b1, 1'b1, 1'b0);
    pclk_wait(delay);
    abort_write();
    clk_wait(FlushClocks);
    fragment();
    push(RestartBits, 1'b1, 1'b1, 1'b1);
    clk_wait(40);
    fragment();
    expected.push_back(make_desc(RestartBits, 1'b1, 1'b1, 1'b1));
    if (no_descs != 1) begin
      $error("push then abort, delay %0d: %0d NO_DESC events, 1 expected", delay, no_descs);
      errors++;
    end
    no_descs = 0;
    expect_taken("push then abort", delay, expected, 0);
  endtask

  // CTRL.ABORT with an empty FIFO and no read, then a read
  task automatic case_abort_empty(int unsigned delay);
    rfl_desc_t expected[$];
    restart_all();
    abort_write();
    pclk_wait(delay);
    push(ReadBits, 1'b1, 1'b1, 1'b0);
    clk_wait(FlushClocks);
    fragment();
    expected.push_back(make_desc(ReadBits, 1'b1, 1'b1, 1'b0));
    expect_taken("abort on an empty FIFO", delay, expected, 0);
  endtask

  // presetn_ni alone for two pclk cycles after two reads, then a restart read
  task automatic case_short_preset();
    rfl_desc_t expected[$];
    restart_all();
    push(ReadBits, 1'b1, 1'b1, 1'b0);
    clk_wait(40);
    fragment();
    push(ReadBits, 1'b1, 1'b1, 1'b0);
    clk_wait(40);
    fragment();
    @(posedge clk);
    #(100);
    prst_n = 1'b0;
    pclk_wait(2);
    prst_n <= 1'b1;
    clk_wait(60);
    pclk_wait(20);
    apb_write(RegCtrl, 1 << CtrlEnableLsb);
    push(RestartBits, 1'b1, 1'b1, 1'b1);
    clk_wait(40);
    fragment();
    repeat (2) expected.push_back(make_desc(ReadBits, 1'b1, 1'b1, 1'b0));
    expected.push_back(make_desc(RestartBits, 1'b1, 1'b1, 1'b1));
    expect_taken("short presetn_ni", 0, expected, 0);
  endtask

  // The rise of fragment A meets a CTRL.ABORT. The abort's access phase ends
  // and then, in the next access, that of a restart descriptor, which ends
  // 4 to 5 clk cycles before the edge that first samples the gate high, so
  // the restart must serve A. The descriptors waiting before the abort are
  // flushed, and fragment B, 300 words after A, finds no descriptor.
  task automatic case_rise_meets_abort(int unsigned waiting, int unsigned phase);
    string     name;
    rfl_desc_t restart_desc;
    time       abort_end;
    time       push_end;
    time       rise_edge;
    name = $sformatf("rise meets abort, %0d waiting, phase %0d", waiting, phase);
    restart_desc = make_desc(ReadBits, 1'b1, 1'b1, 1'b1);
    restart_all();
    repeat (waiting) push(WaitBits, 1'b1, 1'b1, 1'b0);
    clk_wait(40);
    pclk_wait(phase);

    abort_write();
    abort_end = access_end;
    push(ReadBits, 1'b1, 1'b1, 1'b1);
    push_end = access_end;

    do @(posedge clk); while ($time + ClkPs < push_end + 4 * ClkPs);
    rise_edge = $time + ClkPs;
    if (rise_edge - abort_end >= 5 * ClkPs && rise_edge - abort_end < 6 * ClkPs) report_hits++;
    fragment_now();
    expect_counts({name, ", fragment A"}, 1, 0);
    if (taken.size() == 1 && taken[0] != restart_desc) begin
      $error("%s: fragment A took %0d bits, restart %b, %0d bits expected", name,
             taken[0].frag_bits, taken[0].restart, ReadBits);
      errors++;
    end

    settle();
    expect_bit({name, ", ABORT"}, RegIrqStatus, IrqAbort, 1'b1);
    expect_bit({name, ", NO_DESC"}, RegIrqStatus, IrqNoDesc, 1'b0);
    expect_level(name, 0);

    clk_wait(GapWords);
    fragment();
    expect_counts({name, ", fragment B"}, 1, 1);

    // Every read pushed is finished once the restart read ends: the flushed
    // ones at the flush and the restart read at its end
    end_read();
    settle();
    expect_bit({name, ", READ_DONE"}, RegIrqStatus, IrqReadDone, 1'b1);
    expect_bit({name, ", CFG_LOCKED"}, RegStatus, StatusCfgLockedLsb, 1'b0);
  endtask

  // The same with the rise moved from one clk edge after the restart push to
  // eight. Whatever the abort's latency, every rise is accepted or raises
  // NO_DESC, the restart read is taken exactly once, by A or B, and by A when
  // its push ended at least four cycles before A's rise.
  task automatic case_rise_near_abort(int unsigned waiting, int unsigned delay);
    string     name;
    rfl_desc_t restart_desc;
    time       push_end;
    time       rise_edge;
    int        restart_count;
    logic      restart_at_a;
    name = $sformatf("rise near abort, %0d waiting, delay %0d", waiting, delay);
    restart_desc = make_desc(ReadBits, 1'b1, 1'b1, 1'b1);
    restart_all();
    repeat (waiting) push(WaitBits, 1'b1, 1'b1, 1'b0);
    clk_wait(40);

    abort_write();
    push(ReadBits, 1'b1, 1'b1, 1'b1);
    push_end = access_end;
    clk_wait(delay);
    rise_edge = $time + ClkPs;
    fragment_now();
    restart_at_a = taken.size() != 0 && taken[taken.size()-1] == restart_desc;
    clk_wait(GapWords);
    fragment();

    restart_count = 0;
    foreach (taken[i]) begin
      if (taken[i] == restart_desc) restart_count++;
    end
    if (accepted_rises + no_descs + discards != 2 || restart_count != 1 || discards != 0) begin
      $error("%s: %0d rises accepted, %0d NO_DESC, %0d DISCARD, restart read taken %0d times",
             name, accepted_rises, no_descs, discards, restart_count);
      errors++;
    end
    if (rise_edge - push_end >= 4 * ClkPs && !restart_at_a) begin
      $error("%s: restart pushed %0d ps before the rise did not serve it", name,
             rise_edge - push_end);
      errors++;
    end
  endtask

  // Abort raised by the channel, as SYNC_TIMEOUT from the framer or as
  // RATE_ERR, in the clock that ends at the current edge plus one
  task automatic local_abort_next(int unsigned kind);
    if (kind == 0) begin
      frag_done   <= 1'b1;
      frag_status <= FragSyncTimeout;
    end else begin
      rate_err <= 1'b1;
    end
    @(posedge clk);
    frag_done   <= 1'b0;
    frag_status <= FragOk;
    rate_err    <= 1'b0;
  endtask

  function automatic string local_name(int unsigned kind);
    return kind == 0 ? "SYNC_TIMEOUT" : "RATE_ERR";
  endfunction

  // Reads with a first fragment A and the restart read both end, and every
  // flushed read counts as finished, so the lock must be released
  task automatic expect_reads_closed(string name, int unsigned reads);
    repeat (reads) end_read();
    settle();
    expect_bit({name, ", READ_DONE"}, RegIrqStatus, IrqReadDone, 1'b1);
    expect_bit({name, ", CFG_LOCKED"}, RegStatus, StatusCfgLockedLsb, 1'b0);
  endtask

  // Fragment A of a read fails while descriptors wait in the FIFO. A restart
  // descriptor is pushed so that its access phase ends less than three clk
  // cycles before the edge that samples the abort, so the flush must keep
  // it. The next rise comes `delay` clocks after the abort and at least four
  // cycles after the push, so the restart serves it.
  task automatic case_local_abort(int unsigned kind, int unsigned waiting, int unsigned lag,
                                  int unsigned delay);
    string     name;
    rfl_desc_t restart_desc;
    time       push_end;
    time       abort_edge;
    time       rise_edge;
    name = $sformatf("%s flush, %0d waiting, lag %0d, delay %0d", local_name(kind), waiting, lag,
                     delay);
    restart_desc = make_desc(RestartBits, 1'b1, 1'b1, 1'b1);
    restart_all();
    push(ReadBits, 1'b1, 1'b0, 1'b0);
    clk_wait(12);
    fragment();
    repeat (waiting) push(WaitBits, 1'b1, 1'b1, 1'b0);
    clk_wait(40);

    push(RestartBits, 1'b1, 1'b1, 1'b1);
    push_end = access_end;
    @(posedge clk);
    clk_wait(lag);
    abort_edge = $time + ClkPs;
    local_abort_next(kind);
    clk_wait(delay - 1);
    rise_edge = $time + ClkPs;
    if (abort_edge >= push_end + 3 * ClkPs || rise_edge < push_end + 4 * ClkPs) begin
      $error("%s: push %0d ps before the abort and %0d ps before the rise", name,
             abort_edge - push_end, rise_edge - push_end);
      errors++;
    end
    fragment_now();
    expect_counts(name, 2, 0);
    if (taken.size() == 2 && taken[1] != restart_desc) begin
      $error("%s: the rise took %0d bits, restart %b, %0d bits expected", name, taken[1].frag_bits,
             taken[1].restart, RestartBits);
      errors++;
    end

    settle();
    expect_bit({name, ", event"}, RegIrqStatus, kind == 0 ? IrqSyncTimeout : IrqRateErr, 1'b1);
    expect_bit({name, ", NO_DESC"}, RegIrqStatus, IrqNoDesc, 1'b0);
    expect_level(name, 0);
    expect_reads_closed(name, 2);
  endtask

  // SYNC_TIMEOUT in the clock in which CTRL.ABORT is taken. Descriptors
  // pushed before the ABORT write go in any case, also one that has not
  // reached the channel yet (fresh), and the restart pushed after it goes
  // only if the channel already sees it. The rise follows at least four
  // cycles after the restart push.
  task automatic case_local_meets_command(int unsigned waiting, logic fresh, int unsigned phase);
    string     name;
    rfl_desc_t read_desc;
    rfl_desc_t restart_desc;
    time       push_end;
    time       abort_edge;
    logic      restart_at_rise;
    name = $sformatf("abort meets SYNC_TIMEOUT, %0d waiting, fresh %b, phase %0d", waiting, fresh,
                     phase);
    read_desc = make_desc(ReadBits, 1'b1, 1'b0, 1'b0);
    restart_desc = make_desc(RestartBits, 1'b1, 1'b1, 1'b1);
    restart_all();
    push(ReadBits, 1'b1, 1'b0, 1'b0);
    clk_wait(12);
    fragment();
    repeat (waiting) push(WaitBits, 1'b1, 1'b1, 1'b0);
    if (!fresh) clk_wait(40);
    pclk_wait(phase);

    fork
      begin
        abort_write();
        push(RestartBits, 1'b1, 1'b1, 1'b1);
        push_end = access_end;
      end
      begin
        do @(negedge clk); while (!abort_cmd);
        abort_edge  = $time + ClkPs / 2;
        frag_done   = 1'b1;
        frag_status = FragSyncTimeout;
        @(negedge clk);
        frag_done   = 1'b0;
        frag_status = FragOk;
      end
    join
    do @(posedge clk); while ($time + ClkPs < push_end + 4 * ClkPs || $time < abort_edge);
    fragment_now();
    restart_at_rise = taken.size() == 2 && taken[1] == restart_desc;

    if (taken.size() + no_descs != 2 || discards != 0 || taken[0] != read_desc) begin
      $error("%s: %0d fragments accepted, %0d NO_DESC, %0d DISCARD", name, taken.size(), no_descs,
             discards);
      errors++;
    end else if (taken.size() == 2 && !restart_at_rise) begin
      $error("%s: the rise took %0d bits, restart %b", name, taken[1].frag_bits, taken[1].restart);
      errors++;
    end else if (abort_edge < push_end + 3 * ClkPs && !restart_at_rise) begin
      $error("%s: restart pushed %0d ps before the abort was flushed", name, abort_edge - push_end);
      errors++;
    end else if (abort_edge >= push_end + 4 * ClkPs && restart_at_rise) begin
      $error("%s: restart pushed %0d ps before the abort was kept", name, abort_edge - push_end);
      errors++;
    end
    settle();
    expect_level(name, 0);
    expect_reads_closed(name, restart_at_rise ? 2 : 1);
  endtask

  // Reads fill the reads_waiting limit. A first descriptor, and a restart
  // after CTRL.ABORT, then raise NO_DESC and stay in the FIFO until a read
  // ends.
  task automatic case_reads_waiting();
    string     name;
    rfl_desc_t restart_desc;
    name = "reads waiting";
    restart_desc = make_desc(RestartBits, 1'b1, 1'b1, 1'b1);
    restart_all();
    for (int unsigned read = 0; read < Cfg.reads_waiting; read++) begin
      push(ReadBits, 1'b1, 1'b1, 1'b0);
      clk_wait(12);
      fragment();
    end
    expect_counts({name, ", at the limit"}, Cfg.reads_waiting, 0);

    push(ReadBits, 1'b1, 1'b1, 1'b0);
    clk_wait(12);
    fragment();
    expect_counts({name, ", first refused"}, Cfg.reads_waiting, 1);
    settle();
    expect_level({name, ", first refused"}, 1);

    abort_write();
    push(RestartBits, 1'b1, 1'b1, 1'b1);
    clk_wait(40);
    fragment();
    expect_counts({name, ", restart refused"}, Cfg.reads_waiting, 2);
    settle();
    expect_level({name, ", restart refused"}, 1);

    end_read();
    fragment();
    expect_counts({name, ", after a read end"}, Cfg.reads_waiting + 1, 2);
    if (taken.size() == Cfg.reads_waiting + 1 && taken[Cfg.reads_waiting] != restart_desc) begin
      $error("%s: the restart read took %0d bits, %0d expected", name,
             taken[Cfg.reads_waiting].frag_bits, RestartBits);
      errors++;
    end
  endtask

  initial begin
    apb_req = '0;
    access_end = 0;
    rd_gate = 1'b0;
    read_end = 1'b0;
    frag_done = 1'b0;
    frag_status = FragOk;
    rate_err = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    prst_n = 1'b0;
    for (int unsigned delay = 0; delay <= MaxDelay; delay++) begin
      case_abort_push(delay);
      case_abort_twice(delay);
      case_push_abort(delay);
      case_abort_empty(delay);
    end
    case_short_preset();

    // Two accesses fit between 6 and 4 clk cycles before the rise only while
    // pclk is below half the clk period
    foreach (WaitingCounts[index]) begin
      report_hits = 0;
      for (int unsigned phase = 0; phase < PhaseSteps; phase++) begin
        case_rise_meets_abort(WaitingCounts[index], phase);
      end
      $display("rise meets abort, %0d waiting: %0d of %0d runs with the abort 5 to 6 cycles before",
               WaitingCounts[index], report_hits, PhaseSteps);
      if (2 * pclk_ps < ClkPs && report_hits == 0) begin
        $error("rise meets abort, %0d waiting: no run with the abort 5 to 6 cycles before",
               WaitingCounts[index]);
        errors++;
      end
    end
    abort_clock_rises = 0;
    foreach (WaitingCounts[index]) begin
      for (int unsigned delay = 1; delay <= 8; delay++) begin
        case_rise_near_abort(WaitingCounts[index], delay);
      end
    end
    $display("rise near abort: %0d rises in the clock of the abort", abort_clock_rises);

    // Rises from the first clock at least four cycles after the restart push
    // to LocalRiseLast clocks after the abort
    for (int unsigned kind = 0; kind < LocalKinds; kind++) begin
      foreach (WaitingCounts[index]) begin
        for (int unsigned lag = 0; lag <= 1; lag++) begin
          for (int unsigned delay = 3 - lag; delay <= LocalRiseLast; delay++) begin
            case_local_abort(kind, WaitingCounts[index], lag, delay);
          end
        end
      end
    end
    foreach (WaitingCounts[index]) begin
      for (int unsigned phase = 0; phase < MeetPhases; phase++) begin
        case_local_meets_command(WaitingCounts[index], 1'b0, phase);
        case_local_meets_command(WaitingCounts[index], 1'b1, phase);
      end
    end
    case_reads_waiting();

    if (errors != 0) $fatal(1, "TEST FAILED, pclk %0d ps, %0d errors", pclk_ps, errors);
    $display("TEST PASSED, pclk %0d ps", pclk_ps);
    $finish;
  end

  initial begin
    #(500_000_000);
    $fatal(1, "time-out");
  end

endmodule
