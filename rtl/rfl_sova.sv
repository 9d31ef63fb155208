// =============================================================================
// rfl_sova.sv : sliding-window PDNP SOVA detector
// =============================================================================

module rfl_sova
  import rfl_pkg::*;
  import rfl_sova_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertions read the reset synchronously in their disable condition
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                       valid_i,
    input  logic         [Cfg.lanes-1:0][  YWidth-1:0] y_i,
    input  rfl_side_t                                  side_i,
    // verilator lint_off UNUSEDSIGNAL
    // The detector reads only its own tables of the run configuration
    input  rfl_run_cfg_t                               cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                       valid_o,
    output logic         [Cfg.lanes-1:0][LlrWidth-1:0] llr_o,
    output rfl_side_t                                  side_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned EntryLanes = 2 * Lanes;
  localparam int unsigned SlotWidth = $clog2(Lanes);
  localparam int unsigned DelayAddrWidth = $clog2(Cfg.sova_depth - 1);
  localparam int unsigned Window = sova_window(Cfg.sova_warmup, Cfg.sova_block, Cfg.sova_depth);
  localparam int unsigned Engines = sova_engines(Lanes, Window, Cfg.sova_block);
  localparam int unsigned ReadDelay = sova_read_delay(Lanes, Window, Cfg.sova_block);
  localparam int unsigned SideDepth = sova_side_depth(ReadDelay);

  // ===========================================================================
  // Input register and tick clock
  // ===========================================================================

  // Every register past the input stage advances once per input word, so the
  // schedule is fixed in words and a bubble simply stops the detector
  logic                  valid_q;
  y_t        [Lanes-1:0] y_q;
  rfl_side_t             side_q;
  logic                  tick_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    y_q    <= y_i;
    side_q <= side_i;
  end

  // The tick clock also runs in reset, so a reset held from time zero still
  // reaches the registers of the tick domain in simulation
  rfl_clock_gate u_tick_gate (
      .clk_i    (clk_i),
      .en_i     (valid_q || !rst_ni),
      .test_en_i(1'b0),
      .clk_o    (tick_clk)
  );

  // ===========================================================================
  // Predictor multiples
  // ===========================================================================

  // P1, P2 and P1 + P2 of each class in offset binary, for every engine
  typedef logic signed [MultipleWidth-1:0] twos_multiple_t;

  twos_multiple_t [PdnpClasses-1:0] pair_sum_q;
  multiples_t     [PdnpClasses-1:0] multiples;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < PdnpClasses; c++) begin
      pair_sum_q[c] <= MultipleWidth'(cfg_i.pdnp[c].p1) + MultipleWidth'(cfg_i.pdnp[c].p2);
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < PdnpClasses; c++) begin
      twos_multiple_t [2:0] values;
      values = {pair_sum_q[c], MultipleWidth'(cfg_i.pdnp[c].p2), MultipleWidth'(cfg_i.pdnp[c].p1)};
      for (int unsigned v = 0; v < 3; v++) begin
        multiples[c][v] = {~values[v][MultipleWidth-1], values[v][MultipleWidth-2:0]};
      end
    end
  end

  // ===========================================================================
  // Dispatcher
  // ===========================================================================

  logic [    TickWidth-1:0]                     tick;
  logic [      Engines-1:0]                     start;
  logic [RingAddrWidth-1:0]                     start_fetch;
  logic [CollAddrWidth-1:0]                     start_base;
  logic [    SlotWidth-1:0]                     start_slot;
  logic                                         start_zero;
  logic [      Engines-1:0]                     slot;
  logic [      Engines-1:0]                     fetch;
  logic [      Engines-1:0][ RingAddrWidth-1:0] fetch_addr;
  y_t   [   EntryLanes-1:0]                     ring_data;
  y_t   [              1:0]                     history;
  logic [      Engines-1:0][DelayAddrWidth-1:0] delay_waddr;
  logic [      Engines-1:0][DelayAddrWidth-1:0] delay_raddr;

  rfl_sova_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i        (tick_clk),
      .rst_ni       (rst_ni),
      .y_i          (y_q),
      .tick_o       (tick),
      .start_o      (start),
      .start_fetch_o(start_fetch),
      .start_base_o (start_base),
      .start_slot_o (start_slot),
      .start_zero_o (start_zero),
      .slot_o       (slot),
      .fetch_i      (fetch),
      .fetch_addr_i (fetch_addr),
      .ring_data_o  (ring_data),
      .history_o    (history),
      .delay_waddr_o(delay_waddr),
      .delay_raddr_o(delay_raddr)
  );

  // ===========================================================================
  // Engines
  // ===========================================================================

  logic [Engines-1:0]                    write;
  logic [Engines-1:0][CollAddrWidth-1:0] write_addr;
  llr_t [Engines-1:0][        Lanes-1:0] write_data;

  for (genvar e = 0; e < Engines; e++) begin : g_engine
    rfl_sova_engine #(
        .Cfg(Cfg)
    ) u_engine (
        .clk_i        (tick_clk),
        .rst_ni       (rst_ni),
        .pdnp_i       (cfg_i.pdnp),
        .multiples_i  (multiples),
        .branch_m_i   (cfg_i.branch_m),
        .llr_scale_i  (cfg_i.llr_scale),
        .rel_shift_i  (cfg_i.rel_shift),
        .start_i      (start[e]),
        .start_fetch_i(start_fetch),
        .start_base_i (start_base),
        .start_slot_i (start_slot),
        .start_zero_i (start_zero),
        .slot_i       (slot[e]),
        .fetch_o      (fetch[e]),
        .fetch_addr_o (fetch_addr[e]),
        .ring_data_i  (ring_data),
        .history_i    (history),
        .delay_waddr_i(delay_waddr[e]),
        .delay_raddr_i(delay_raddr[e]),
        .write_o      (write[e]),
        .write_addr_o (write_addr[e]),
        .write_data_o (write_data[e])
    );
  end

  // ===========================================================================
  // Collector and sideband FIFO
  // ===========================================================================

  logic                  read;
  llr_t      [Lanes-1:0] read_data;
  logic                  primed;
  rfl_side_t             side_delayed;

  rfl_sova_collect #(
      .Cfg(Cfg)
  ) u_collect (
      .clk_i       (tick_clk),
      .rst_ni      (rst_ni),
      .tick_i      (tick),
      .write_i     (write),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .read_o      (read),
      .read_data_o (read_data),
      .primed_o    (primed)
  );

  rfl_sova_side_fifo #(
      .Depth(SideDepth)
  ) u_side_fifo (
      .clk_i (tick_clk),
      .rst_ni(rst_ni),
      .push_i(1'b1),
      .side_i(side_q),
      .pop_i (read),
      .side_o(side_delayed)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================

  llr_t      [Lanes-1:0] llr_q;
  rfl_side_t             side_out_q;

  always_ff @(posedge tick_clk) begin
    llr_q      <= read_data;
    side_out_q <= side_delayed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_q && primed;
    end
  end

  assign llr_o  = llr_q;
  assign side_o = side_out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_output_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(llr_o))
  else $error("unknown LLR on a valid word");

  // The detector never emits the erasure value
  logic zero_llr;

  always_comb begin
    zero_llr = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      zero_llr |= llr_o[l] == '0;
    end
  end

  a_no_zero_llr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !zero_llr)
  else $error("zero LLR on a valid word");
`endif

endmodule
