// =============================================================================
// rfl_sova_dispatch.sv : sample ring and window schedule
// =============================================================================

module rfl_sova_dispatch
  import rfl_pkg::*;
  import rfl_sova_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned EntryLanes = 2 * Lanes,
    localparam int unsigned SlotWidth = $clog2(Lanes),
    localparam int unsigned DelayAddrWidth = $clog2(Cfg.sova_depth - 1),
    localparam int unsigned Engines = sova_engines(
        Lanes, sova_window(Cfg.sova_warmup, Cfg.sova_block, Cfg.sova_depth), Cfg.sova_block
    )
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  y_t   [        Lanes-1:0]                     y_i,
    output logic [    TickWidth-1:0]                     tick_o,
    // Window starts
    output logic [      Engines-1:0]                     start_o,
    output logic [RingAddrWidth-1:0]                     start_fetch_o,
    output logic [CollAddrWidth-1:0]                     start_base_o,
    output logic [    SlotWidth-1:0]                     start_slot_o,
    output logic                                         start_zero_o,
    // Ring reads
    output logic [      Engines-1:0]                     slot_o,
    input  logic [      Engines-1:0]                     fetch_i,
    input  logic [      Engines-1:0][ RingAddrWidth-1:0] fetch_addr_i,
    output y_t   [   EntryLanes-1:0]                     ring_data_o,
    output y_t   [              1:0]                     history_o,
    // Engine delay RAM addresses, one pair per engine
    output logic [      Engines-1:0][DelayAddrWidth-1:0] delay_waddr_o,
    output logic [      Engines-1:0][DelayAddrWidth-1:0] delay_raddr_o
);

  localparam int unsigned Warmup = Cfg.sova_warmup;
  localparam int unsigned BlockWords = Cfg.sova_block / Lanes;
  localparam int unsigned BlockWidth = $clog2(BlockWords);
  localparam int unsigned EntryWidth = $clog2(EntryLanes);
  localparam int unsigned EngineWidth = $clog2(Engines);
  localparam int unsigned WarmupWords = Warmup / Lanes;
  localparam int unsigned DelaySteps = Cfg.sova_depth - 2;

  // Tick at which block k's history word arrives, and at which its engine
  // takes the first step, both relative to the block's first core word
  localparam int unsigned HistoryLead = WarmupWords + 1;
  localparam int unsigned FirstStep = EntryLanes + 2;

  // ===========================================================================
  // Tick counter
  // ===========================================================================

  logic [TickWidth-1:0] tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
    end
  end

  assign tick_o = tick_q;

  // ===========================================================================
  // Sample ring, two words per entry
  // ===========================================================================

  typedef y_t [EntryLanes-1:0] entry_t;

  y_t   [            Lanes-1:0] low_word_q;
  logic [    RingAddrWidth-1:0] read_addr;
  logic [EntryLanes*YWidth-1:0] ring_wdata;
  logic [EntryLanes*YWidth-1:0] ring_rdata;

  always_ff @(posedge clk_i) begin
    low_word_q <= y_i;
  end

  always_comb begin
    read_addr = '0;
    for (int unsigned e = 0; e < Engines; e++) begin
      read_addr |= fetch_i[e] ? fetch_addr_i[e] : '0;
    end
  end

  rfl_rf_ram #(
      .Depth(RingDepth),
      .Width(EntryLanes * YWidth)
  ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (tick_q[0]),
      .waddr_i(tick_q[TickWidth-1:1]),
      .wdata_i(ring_wdata),
      .re_i   (|fetch_i),
      .raddr_i(read_addr),
      .rdata_o(ring_rdata)
  );

  assign ring_wdata  = {y_i, low_word_q};
  assign ring_data_o = entry_t'(ring_rdata);

  // Each engine owns one read slot in every two words
  logic [EntryWidth-1:0] slot_phase;

  assign slot_phase = EntryWidth'(tick_q - 1'b1);

  always_comb begin
    for (int unsigned e = 0; e < Engines; e++) begin
      slot_o[e] = slot_phase == EntryWidth'(e);
    end
  end

  // ===========================================================================
  // Block starts, round robin over the engines
  // ===========================================================================

  logic                   block_start;
  logic [EngineWidth-1:0] engine_q;
  logic                   started_q;

  assign block_start = tick_q[BlockWidth-1:0] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q  <= '0;
      started_q <= 1'b0;
    end else if (block_start) begin
      engine_q  <= (engine_q == EngineWidth'(Engines - 1)) ? '0 : engine_q + 1'b1;
      started_q <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < Engines; e++) begin
      start_o[e] = block_start && engine_q == EngineWidth'(e);
    end
  end

  assign start_fetch_o = RingAddrWidth'((tick_q - TickWidth'(WarmupWords)) >> 1);
  assign start_base_o  = tick_q[CollAddrWidth-1:0];
  assign start_slot_o  = tick_q[BlockWidth+:SlotWidth];
  assign start_zero_o  = !started_q;

  // ===========================================================================
  // Predictor history at each window start
  // ===========================================================================

  // Two blocks are in flight between the history word and the first step
  y_t   [          1:0][1:0] history_q;
  logic [TickWidth-1:0]      history_tick;
  logic [TickWidth-1:0]      first_step_tick;

  assign history_tick    = tick_q + TickWidth'(HistoryLead);
  assign first_step_tick = tick_q - TickWidth'(FirstStep);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (history_tick[BlockWidth-1:0] == '0) begin
      history_q[history_tick[BlockWidth]] <= {y_i[Lanes-2], y_i[Lanes-1]};
    end
  end

  assign history_o = history_q[first_step_tick[BlockWidth]];

  // ===========================================================================
  // Engine delay RAM addresses
  // ===========================================================================

  // Every engine gets its own write address counter, so no single net drives
  // the address pins of all N_E delay RAMs. Each copy counts from its own
  // state, which keeps synthesis from merging the copies into one. The read
  // address is taken from the same copy, so the two can never meet, not even
  // in the first clock from a random power-up state.
  logic [Engines-1:0][DelayAddrWidth-1:0] delay_waddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_waddr_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Engines; e++) begin
        delay_waddr_q[e] <= delay_waddr_q[e] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < Engines; e++) begin
      delay_raddr_o[e] = delay_waddr_q[e] - DelayAddrWidth'(DelaySteps);
    end
  end

  assign delay_waddr_o = delay_waddr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Engines <= EntryLanes)
    else $fatal(1, "more engines than ring read slots");
    assert (Warmup % EntryLanes == 0 && Cfg.sova_block % EntryLanes == 0)
    else $fatal(1, "windows must start on ring entries");
  end

  a_one_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fetch_i))
  else $error("two engines read the ring in one slot");

  a_fetch_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fetch_i & ~slot_o) == '0)
  else $error("ring read outside the engine's slot");

  // Every copy of the delay RAM addresses against the tick
  logic [DelayAddrWidth-1:0] delay_waddr_tick;
  logic [DelayAddrWidth-1:0] delay_raddr_tick;
  logic                      delay_addr_match;

  assign delay_waddr_tick = tick_q[DelayAddrWidth-1:0];
  assign delay_raddr_tick = DelayAddrWidth'(tick_q - TickWidth'(DelaySteps));

  always_comb begin
    delay_addr_match = 1'b1;
    for (int unsigned e = 0; e < Engines; e++) begin
      delay_addr_match &= delay_waddr_q[e] == delay_waddr_tick;
      delay_addr_match &= delay_raddr_o[e] == delay_raddr_tick;
    end
  end

  a_delay_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) delay_addr_match)
  else $error("delay RAM address copy off the tick");
`endif

endmodule
