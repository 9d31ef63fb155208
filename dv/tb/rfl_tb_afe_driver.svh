// =============================================================================
// rfl_tb_afe_driver.svh : plays the ADC waveform file on the AFE port
// =============================================================================

class rfl_tb_afe_driver;
  virtual rfl_tb_afe_if            vif;
  int unsigned                     lanes;
  bit                              gate       [$];
  bit                   [7:0][5:0] words      [$];
  int                              rises      [$];
  int                              falls      [$];
  int                              clock;
  bit                              started;
  // Time of the edge that drives word 0, and the clock period
  realtime                         first_edge;
  realtime                         period;

  function new(virtual rfl_tb_afe_if vif, int unsigned lanes);
    this.vif     = vif;
    this.lanes   = lanes;
    this.clock   = -1;
    this.started = 0;
    this.period  = 0;
  endfunction

  // ===========================================================================
  // Waveform file
  // ===========================================================================

  function void load(string path);
    int            fd;
    int            code;
    int            rd_gate;
    int            value;
    bit [7:0][5:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read %s", path);
    forever begin
      code = $fscanf(fd, "%d", rd_gate);
      if (code != 1) break;
      if (rd_gate != 0 && rd_gate != 1)
        $fatal(1, "%s line %0d: read gate %0d", path, gate.size() + 1, rd_gate);
      word = '0;
      for (int lane = 0; lane < int'(lanes); lane++) begin
        code = $fscanf(fd, "%d", value);
        if (code != 1 || value < -32 || value > 31)
          $fatal(1, "%s line %0d: bad sample in lane %0d", path, gate.size() + 1, lane);
        word[lane] = 6'(value);
      end
      if (rd_gate == 1 && (gate.size() == 0 || gate[$] == 1'b0)) rises.push_back(gate.size());
      if (rd_gate == 0 && gate.size() > 0 && gate[$] == 1'b1) falls.push_back(gate.size());
      gate.push_back(rd_gate[0]);
      words.push_back(word);
    end
    $fclose(fd);
    if (gate.size() == 0) $fatal(1, "%s is empty", path);
    if (rises.size() != falls.size()) $fatal(1, "%s ends with the read gate high", path);
  endfunction

  // ===========================================================================
  // Playback
  // ===========================================================================

  task run();
    vif.rd_gate <= 1'b0;
    vif.adc     <= '0;
    wait (started);
    for (int i = 0; i < gate.size(); i++) begin
      @(posedge vif.clk);
      vif.rd_gate <= gate[i];
      vif.adc     <= words[i];
      clock = i;
      if (i == 0) first_edge = $realtime;
      if (i == 1) period = $realtime - first_edge;
    end
    forever begin
      @(posedge vif.clk);
      vif.rd_gate <= 1'b0;
      vif.adc     <= '0;
      clock++;
    end
  endtask

  task wait_clock(int target);
    while (clock < target) @(posedge vif.clk);
  endtask

  function int length();
    return gate.size();
  endfunction
endclass
