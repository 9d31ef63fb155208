// =============================================================================
// rfl_tb_axis_agent.svh : AXI4-Stream sink with backpressure and monitor
// =============================================================================

typedef class rfl_tb_scoreboard;

// =============================================================================
// Observed sector
// =============================================================================

class rfl_tb_obs_sector;
  int llr         [$];
  int beats;
  int bad_sos;
  int bad_user;
  bit overflow;
  bit trunc;
  bit ta;
  bit complete;
  int stalls;
  int bubbles;
  int start_clock;
  int end_clock;
  int gap;
endclass

// =============================================================================
// Sink and monitor
// =============================================================================

class rfl_tb_axis_agent;
  virtual rfl_tb_axis_if vif;
  virtual rfl_tb_rst_if  rst;
  rfl_tb_afe_driver      afe;
  rfl_tb_scoreboard      sb;
  rfl_tb_rng             rng;
  int unsigned           lanes;

  // Backpressure
  int                    bp_percent;
  int                    budget;
  int                    stall_start;
  int                    stall_clocks;

  rfl_tb_obs_sector      current;
  int                    beats;
  int                    last_end;

  function new(virtual rfl_tb_axis_if vif, virtual rfl_tb_rst_if rst, rfl_tb_afe_driver afe,
               rfl_tb_rng rng, int unsigned lanes);
    this.vif          = vif;
    this.rst          = rst;
    this.afe          = afe;
    this.rng          = rng;
    this.lanes        = lanes;
    this.bp_percent   = 0;
    this.budget       = 0;
    this.stall_start  = -1;
    this.stall_clocks = 0;
    this.current      = null;
    this.beats        = 0;
    this.last_end     = -1;
  endfunction

  task run_sink();
    bit ready;
    vif.tready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      ready = 1'b1;
      if (stall_start >= 0 && afe.clock >= stall_start && afe.clock < stall_start + stall_clocks)
        ready = 1'b0;
      else if (budget > 0 && int'(rng.below(100)) < bp_percent) begin
        ready = 1'b0;
        budget--;
      end
      vif.tready <= ready;
    end
  endtask

  // Sampled mid-cycle, where tvalid, tready and the payload are stable for the
  // next rising edge.
  task run_monitor();
    bit in_reset;
    in_reset = 1'b0;
    forever begin
      @(negedge vif.clk);
      if (rst.rst_n !== 1'b1) begin
        if (!in_reset) begin
          sb.channel_reset(current);
          current  = null;
          last_end = -1;
        end
        in_reset = 1'b1;
        continue;
      end
      in_reset = 1'b0;
      if (vif.tvalid === 1'b1 && vif.tready === 1'b0 && current != null) current.stalls++;
      if (vif.tvalid !== 1'b1 && vif.tready === 1'b1 && current != null) current.bubbles++;
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) beat();
    end
  endtask

  function void beat();
    logic [5:0] value;
    if (current == null) begin
      current             = new();
      current.start_clock = afe.clock;
      current.gap         = last_end < 0 ? -1 : afe.clock - last_end - 1;
      if (vif.tuser[TuserSos] !== 1'b1) current.bad_sos++;
    end else if (vif.tuser[TuserSos] !== 1'b0) current.bad_sos++;
    for (int lane = 0; lane < int'(lanes); lane++) begin
      value = vif.tdata[lane];
      current.llr.push_back(int'($signed(value)));
    end
    current.beats++;
    beats++;
    if (vif.tlast === 1'b1) begin
      current.overflow  = vif.tuser[TuserOverflow];
      current.trunc     = vif.tuser[TuserTrunc];
      current.ta        = vif.tuser[TuserTa];
      current.complete  = 1'b1;
      current.end_clock = afe.clock;
      last_end          = afe.clock;
      sb.sector(current);
      current = null;
    end else if (vif.tuser[3:1] !== 3'b000) current.bad_user++;
  endfunction
endclass
