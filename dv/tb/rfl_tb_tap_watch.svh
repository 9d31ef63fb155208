// =============================================================================
// rfl_tb_tap_watch.svh : adapted equalizer taps read during a sector
// =============================================================================

class rfl_tb_tap_watch;
  // Clocks between the end of one readout and the start of the next, and
  // clocks that a readout of every tap can take
  localparam int Period = 64;
  localparam int Readout = 256;

  rfl_tb_apb_agent  apb;
  rfl_tb_afe_driver afe;
  rfl_tb_scenario   sc;
  int unsigned      taps;

  int               start    [];
  int               low      [];
  int               high     [];
  int               readouts;

  function new(rfl_tb_apb_agent apb, rfl_tb_afe_driver afe, rfl_tb_scenario sc, int unsigned taps);
    this.apb      = apb;
    this.afe      = afe;
    this.sc       = sc;
    this.taps     = taps;
    this.start    = new[taps];
    this.low      = new[taps];
    this.high     = new[taps];
    this.readouts = 0;
  endfunction

  // The first readout is taken at the end of the preamble, the last before
  // the end of the data. The firmware makes no APB access between its pushes
  // and the end of the data, so the readouts cannot meet one of its own.
  task run();
    rfl_tb_frag frag;
    int         first_clock;
    int         last_clock;
    if (sc.actions.size() != 0 || sc.frags.size() != 1)
      $fatal(1, "tap watch needs one fragment and no timed action");
    wait (afe.started);
    frag        = sc.frags[0];
    first_clock = frag.rise_clock + int'(frag.preamble_bits / sc.lanes);
    last_clock  = frag.fall_clock - Readout;
    afe.wait_clock(first_clock);
    while (afe.clock < last_clock) begin
      for (int i = 0; i < int'(taps); i++) begin
        bit [31:0] data;
        int        value;
        apb.read(RegFirAdapt + 12'(4 * i), data);
        value = int'($signed(data[9:0]));
        if (readouts == 0) start[i] = value;
        if (readouts == 0 || value < low[i]) low[i] = value;
        if (readouts == 0 || value > high[i]) high[i] = value;
      end
      readouts++;
      afe.wait_clock(afe.clock + Period);
    end
  endtask

  function void check();
    int drift;
    int worst;
    int bound;
    worst = 0;
    drift = 0;
    foreach (low[i]) begin
      int away;
      rfl_tb_log::info(
          $sformatf("TAP %0d starts at %0d, stays within %0d to %0d", i, start[i], low[i], high[i]
          ));
      away = high[i] - start[i] > start[i] - low[i] ? high[i] - start[i] : start[i] - low[i];
      if (away > drift) begin
        drift = away;
        worst = i;
      end
    end
    rfl_tb_log::info($sformatf(
                     "TAPS drift %0d LSB at tap %0d over %0d readouts", drift, worst, readouts));
    rfl_tb_log::check(readouts >= 2, "tap watch: fewer than two readouts in the data field");
    if (!$value$plusargs("tap_drift_max=%d", bound))
      rfl_tb_log::error("tap watch: no drift bound given");
    else
      rfl_tb_log::check(drift <= bound, $sformatf(
                        "tap %0d drifted by %0d LSB, bound %0d", worst, drift, bound));
  endfunction
endclass
