// =============================================================================
// rfl_sova_engine.sv : one sliding-window SOVA engine
// =============================================================================

module rfl_sova_engine
  import rfl_pkg::*;
  import rfl_sova_pkg::*;
#(
    parameter  rfl_cfg_t    Cfg            = RflCfgDefault,
    localparam int unsigned Lanes          = Cfg.lanes,
    localparam int unsigned EntryLanes     = 2 * Lanes,
    localparam int unsigned SlotWidth      = $clog2(Lanes),
    localparam int unsigned DelayAddrWidth = $clog2(Cfg.sova_depth - 1)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  rfl_pdnp_class_t [   PdnpClasses-1:0]      pdnp_i,
    input  multiples_t      [   PdnpClasses-1:0]      multiples_i,
    input  logic            [      Branches-1:0][7:0] branch_m_i,
    input  logic            [    ScaleWidth-1:0]      llr_scale_i,
    input  rel_shift_t                                rel_shift_i,
    // Dispatcher
    input  logic                                      start_i,
    input  logic            [ RingAddrWidth-1:0]      start_fetch_i,
    input  logic            [ CollAddrWidth-1:0]      start_base_i,
    input  logic            [     SlotWidth-1:0]      start_slot_i,
    input  logic                                      start_zero_i,
    input  logic                                      slot_i,
    output logic                                      fetch_o,
    output logic            [ RingAddrWidth-1:0]      fetch_addr_o,
    input  y_t              [    EntryLanes-1:0]      ring_data_i,
    input  y_t              [               1:0]      history_i,
    input  logic            [DelayAddrWidth-1:0]      delay_waddr_i,
    input  logic            [DelayAddrWidth-1:0]      delay_raddr_i,
    // Collector
    output logic                                      write_o,
    output logic            [ CollAddrWidth-1:0]      write_addr_o,
    output llr_t            [         Lanes-1:0]      write_data_o
);

  localparam int unsigned Warmup = Cfg.sova_warmup;
  localparam int unsigned Block = Cfg.sova_block;
  localparam int unsigned Window = sova_window(Warmup, Block, Cfg.sova_depth);
  localparam int unsigned Fetches = sova_fetches(Lanes, Window);
  localparam int unsigned StepWidth = $clog2(Window + 1);
  localparam int unsigned FetchWidth = $clog2(Fetches + 1);
  localparam int unsigned PositionWidth = $clog2(EntryLanes);
  localparam int unsigned LeadWidth = $clog2(EntryLanes + 2);
  localparam int unsigned OutEnd = Block + Lanes;
  localparam int unsigned OutWidth = $clog2(OutEnd + 1);

  // Steps of the window start one entry and one cycle after the dispatch
  localparam int unsigned Lead = EntryLanes + 1;

  // Cycle before the LLR of the first core bit
  localparam int unsigned OutTrigger = Window - Block + LlrDelay - 1;

  // ===========================================================================
  // Window registers
  // ===========================================================================

  logic [CollAddrWidth-1:0] base_q;
  logic [    SlotWidth-1:0] slot_q;
  logic                     zero_q;
  logic [    LeadWidth-1:0] lead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      slot_q <= '0;
      zero_q <= 1'b0;
      lead_q <= LeadWidth'(Lead);
    end else if (start_i) begin
      base_q <= start_base_i;
      slot_q <= start_slot_i;
      zero_q <= start_zero_i;
      lead_q <= '0;
    end else if (lead_q != LeadWidth'(Lead)) begin
      lead_q <= lead_q + 1'b1;
    end
  end

  // ===========================================================================
  // Ring fetch
  // ===========================================================================

  logic [RingAddrWidth-1:0] fetch_addr_q;
  logic [   FetchWidth-1:0] fetch_left_q;
  logic                     fill_bank_q;
  logic                     load_q;
  logic                     load_bank_q;

  assign fetch_o      = slot_i && fetch_left_q != '0;
  assign fetch_addr_o = fetch_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_addr_q <= '0;
      fetch_left_q <= '0;
      fill_bank_q  <= 1'b0;
      load_q       <= 1'b0;
      load_bank_q  <= 1'b0;
    end else begin
      load_q <= fetch_o;
      if (fetch_o) begin
        load_bank_q <= fill_bank_q;
        fill_bank_q <= !fill_bank_q;
      end
      if (start_i) begin
        fetch_addr_q <= start_fetch_i;
        fetch_left_q <= FetchWidth'(Fetches);
      end else if (fetch_o) begin
        fetch_addr_q <= fetch_addr_q + 1'b1;
        fetch_left_q <= fetch_left_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Prefetch banks, clock-gated
  // ===========================================================================

  y_t   [EntryLanes-1:0] bank0_q;
  y_t   [EntryLanes-1:0] bank1_q;
  logic                  bank0_clk;
  logic                  bank1_clk;

  rfl_clock_gate u_bank0_gate (
      .clk_i    (clk_i),
      .en_i     (load_q && !load_bank_q),
      .test_en_i(1'b0),
      .clk_o    (bank0_clk)
  );

  rfl_clock_gate u_bank1_gate (
      .clk_i    (clk_i),
      .en_i     (load_q && load_bank_q),
      .test_en_i(1'b0),
      .clk_o    (bank1_clk)
  );

  always_ff @(posedge bank0_clk) begin
    bank0_q <= ring_data_i;
  end

  always_ff @(posedge bank1_clk) begin
    bank1_q <= ring_data_i;
  end

  // ===========================================================================
  // Step counter and sample select
  // ===========================================================================

  logic [    StepWidth-1:0] step_q;
  logic                     stepping;
  logic [PositionWidth-1:0] position;
  logic                     read_bank_q;
  y_t                       bank_sample;
  y_t                       sample;

  assign stepping = step_q != StepWidth'(Window);
  assign position = step_q[PositionWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= StepWidth'(Window);
      read_bank_q <= 1'b0;
    end else begin
      if (lead_q == LeadWidth'(Lead - 1)) begin
        step_q <= '0;
      end else if (stepping) begin
        step_q <= step_q + 1'b1;
      end
      if (stepping && (position == PositionWidth'(EntryLanes - 1) ||
                       step_q == StepWidth'(Window - 1))) begin
        read_bank_q <= !read_bank_q;
      end
    end
  end

  assign bank_sample = read_bank_q ? bank1_q[position] : bank0_q[position];

  // Samples ahead of the first word after reset read as zero
  assign sample = (zero_q && step_q < StepWidth'(Warmup)) ? '0 : bank_sample;

  // ===========================================================================
  // Sample and predictor history
  // ===========================================================================

  y_t   y_q;
  y_t   y1_q;
  y_t   y2_q;
  logic window_first;

  assign window_first = step_q == '0;

  always_ff @(posedge clk_i) begin
    y_q  <= sample;
    y1_q <= window_first ? (zero_q ? '0 : history_i[0]) : y_q;
    y2_q <= window_first ? (zero_q ? '0 : history_i[1]) : y1_q;
  end

  // ===========================================================================
  // Branch metrics, ACS, survivors and reliability
  // ===========================================================================

  bm_t  [Branches-1:0] bm;
  pm_t  [  States-1:0] pm;
  logic [  States-1:0] dec;
  rel_t [  States-1:0] delta;
  llr_t                llr;

  rfl_sova_bm u_bm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .y_i        (y_q),
      .y1_i       (y1_q),
      .y2_i       (y2_q),
      .pdnp_i     (pdnp_i),
      .multiples_i(multiples_i),
      .branch_m_i (branch_m_i),
      .bm_o       (bm)
  );

  rfl_sova_acs u_acs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_i     (step_q == StepWidth'(AcsDelay)),
      .rel_shift_i(rel_shift_i),
      .bm_i       (bm),
      .pm_o       (pm),
      .dec_o      (dec),
      .delta_o    (delta)
  );

  rfl_sova_surv #(
      .Cfg(Cfg)
  ) u_surv (
      .clk_i        (clk_i),
      .pm_i         (pm),
      .dec_i        (dec),
      .delta_i      (delta),
      .delay_waddr_i(delay_waddr_i),
      .delay_raddr_i(delay_raddr_i),
      .llr_scale_i  (llr_scale_i),
      .llr_o        (llr)
  );

  // ===========================================================================
  // Core LLRs to words
  // ===========================================================================

  logic [     OutWidth-1:0] out_q;
  logic [    SlotWidth-1:0] out_slot_q;
  logic [CollAddrWidth-1:0] out_base_q;
  llr_t [        Lanes-2:0] gather_q;
  logic                     word_done;

  assign word_done = out_q < OutWidth'(Block) && out_q[SlotWidth-1:0] == SlotWidth'(Lanes - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q      <= OutWidth'(OutEnd);
      out_slot_q <= '0;
      out_base_q <= '0;
    end else if (step_q == StepWidth'(OutTrigger)) begin
      out_q      <= '0;
      out_slot_q <= slot_q;
      out_base_q <= base_q;
    end else if (out_q != OutWidth'(OutEnd)) begin
      out_q <= out_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l + 2 < Lanes; l++) begin
      gather_q[l] <= gather_q[l+1];
    end
    gather_q[Lanes-2] <= llr;
  end

  logic             hold_clk;
  llr_t [Lanes-1:0] hold_q;

  rfl_clock_gate u_hold_gate (
      .clk_i    (clk_i),
      .en_i     (word_done),
      .test_en_i(1'b0),
      .clk_o    (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    hold_q[Lanes-2:0] <= gather_q;
    hold_q[Lanes-1]   <= llr;
  end

  // Each word waits for the slot of its block so that the P engines in their
  // core share the one collector write port
  assign write_o      = out_q >= OutWidth'(Lanes) && out_q != OutWidth'(OutEnd) &&
                        out_q[SlotWidth-1:0] == out_slot_q;
  assign write_addr_o = out_base_q + CollAddrWidth'(out_q >> SlotWidth) - 1'b1;
  assign write_data_o = hold_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> fetch_left_q == '0)
  else $error("engine restarted with fetches outstanding");

  a_step_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lead_q == LeadWidth'(Lead - 1) |-> !stepping || step_q == StepWidth'(Window - 1))
  else $error("engine window overlaps the previous one");

  a_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_q && stepping |-> load_bank_q != read_bank_q)
  else $error("ring entry loaded into the bank being read");
`endif

endmodule
