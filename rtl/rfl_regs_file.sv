// =============================================================================
// rfl_regs_file.sv : APB slave and register file
// =============================================================================

module rfl_regs_file
  import rfl_pkg::*;
  import rfl_reg_pkg::*;
#(
    parameter rfl_cfg_t Cfg       = RflCfgDefault,
    parameter type      apb_req_t = rfl_apb_req_t,
    parameter type      apb_rsp_t = rfl_apb_rsp_t
) (
    input  logic                               pclk_i,
    input  logic                               prst_ni,
    // PPROT is ignored
    // verilator lint_off UNUSEDSIGNAL
    input  apb_req_t                           apb_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t                           apb_rsp_o,
    output logic                               irq_o,
    // Descriptor FIFO, write side
    output logic                               desc_push_o,
    output rfl_desc_t                          desc_o,
    input  logic                               desc_full_i,
    input  logic                               desc_rst_i,
    input  logic          [DescLevelWidth-1:0] desc_level_i,
    // Controls
    output logic                               enable_o,
    output logic                               abort_toggle_o,
    output logic                               fir_reload_toggle_o,
    output logic                               cnt_clear_toggle_o,
    output rfl_run_cfg_t                       cfg_o,
    // Status
    input  logic                               chan_reset_i,
    input  rfl_snapshot_t                      snapshot_i,
    input  logic                               snapshot_update_i
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Taps = Cfg.fir_taps;
  localparam int unsigned Depth = Cfg.sova_depth;
  localparam int unsigned IndexBits = 4;
  localparam int unsigned StrbBits = ApbDataWidth / 8;

  typedef logic [ApbDataWidth-1:0] word_t;
  typedef logic [IndexBits-1:0] index_t;

  // verilog_format: off
  typedef logic [3:0] reg_sel_t;

  localparam reg_sel_t SelNone      = 4'd0;
  localparam reg_sel_t SelId        = 4'd1;
  localparam reg_sel_t SelBuild     = 4'd2;
  localparam reg_sel_t SelCtrl      = 4'd3;
  localparam reg_sel_t SelStatus    = 4'd4;
  localparam reg_sel_t SelIrqStatus = 4'd5;
  localparam reg_sel_t SelIrqEnable = 4'd6;
  localparam reg_sel_t SelDescPush  = 4'd7;
  localparam reg_sel_t SelDescLevel = 4'd8;
  localparam reg_sel_t SelCounter   = 4'd9;
  localparam reg_sel_t SelFirAdapt  = 4'd10;
  localparam reg_sel_t SelCfg       = 4'd11;
  // verilog_format: on

  // ===========================================================================
  // Helper functions
  // ===========================================================================

  function automatic logic in_array(logic [ApbAddrWidth-1:0] address, logic [ApbAddrWidth-1:0] base,
                                    int unsigned count);
    return address >= base && {1'b0, address} < {1'b0, base} + (ApbAddrWidth + 1)'(4 * count);
  endfunction

  function automatic index_t array_index(logic [ApbAddrWidth-1:0] address,
                                         logic [ApbAddrWidth-1:0] base);
    return index_t'((address - base) >> 2);
  endfunction

  function automatic logic is_read_only(reg_sel_t sel);
    return sel inside {SelId, SelBuild, SelStatus, SelDescLevel, SelCounter, SelFirAdapt};
  endfunction

  function automatic logic desc_word_valid(logic [DescFragBitsWidth-1:0] frag_bits, logic first,
                                           logic restart, logic [StrbBits-1:0] strb);
    return strb == '1 && frag_bits != '0 && (frag_bits & DescFragBitsWidth'(Lanes - 1)) == '0 &&
           (first || !restart);
  endfunction

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic     [ApbAddrWidth-1:0] addr;
  reg_sel_t                    setup_sel;
  index_t                      setup_index;
  logic                        cfg_hit;

  assign addr = apb_req_i.paddr;

  always_comb begin
    setup_sel   = SelNone;
    setup_index = '0;
    if (addr[1:0] == 2'b00) begin
      case (addr)
        RegId:        setup_sel = SelId;
        RegBuild:     setup_sel = SelBuild;
        RegCtrl:      setup_sel = SelCtrl;
        RegStatus:    setup_sel = SelStatus;
        RegIrqStatus: setup_sel = SelIrqStatus;
        RegIrqEnable: setup_sel = SelIrqEnable;
        RegDescPush:  setup_sel = SelDescPush;
        RegDescLevel: setup_sel = SelDescLevel;
        RegCntSectors, RegCntOverflow, RegCntTrunc, RegCntSyncTimeout, RegCntTa,
        RegCntDiscard: begin
          setup_sel   = SelCounter;
          setup_index = array_index(addr, RegCntSectors);
        end
        default: begin
          if (cfg_hit) begin
            setup_sel = SelCfg;
          end else if (in_array(addr, RegFirAdapt0, Taps)) begin
            setup_sel   = SelFirAdapt;
            setup_index = array_index(addr, RegFirAdapt0);
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Read value, merge and checks in the setup phase
  // ===========================================================================

  logic                 enable_q;
  logic  [IrqWidth-1:0] irq_status_q;
  logic  [IrqWidth-1:0] irq_enable_q;
  logic                 cfg_locked;
  word_t                status_word;
  word_t                cfg_read;
  word_t                setup_read;
  word_t                strb_mask;
  word_t                setup_merged;
  logic                 cfg_valid;
  logic                 setup_refused;
  logic                 setup;
  logic                 access;

  assign setup  = apb_req_i.psel & ~apb_req_i.penable;
  assign access = apb_req_i.psel & apb_req_i.penable;

  always_comb begin
    status_word                                         = '0;
    status_word[StatusBusyLsb]                          = snapshot_i.busy;
    status_word[StatusLockLsb]                          = snapshot_i.lock;
    status_word[StatusChanResetLsb]                     = chan_reset_i;
    status_word[StatusCfgLockedLsb]                     = cfg_locked;
    status_word[StatusSyncErrsLsb+:StatusSyncErrsWidth] = snapshot_i.sync_errs;
  end

  always_comb begin
    setup_read = '0;
    case (setup_sel)
      SelId: setup_read = IdValue;
      SelBuild:
      setup_read =
          build_value(BuildLanesWidth'(Lanes), BuildTapsWidth'(Taps), BuildDepthWidth'(Depth));
      SelCtrl: setup_read[CtrlEnableLsb] = enable_q;
      SelStatus: setup_read = status_word;
      SelIrqStatus: setup_read[IrqWidth-1:0] = irq_status_q;
      SelIrqEnable: setup_read[IrqWidth-1:0] = irq_enable_q;
      SelDescLevel: setup_read[DescLevelWidth-1:0] = desc_level_i;
      SelCounter: setup_read = snapshot_i.counters[setup_index[2:0]];
      SelFirAdapt: setup_read[FirTapValueWidth-1:0] = snapshot_i.taps[setup_index[3:0]];
      SelCfg: setup_read = cfg_read;
      default: setup_read = '0;
    endcase
  end

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < StrbBits; byte_index++) begin
      strb_mask[8*byte_index+:8] = {8{apb_req_i.pstrb[byte_index]}};
    end
  end

  // W1C and W1P bits merge against zero, so the stored word is the set bits
  always_comb begin
    if (setup_sel == SelIrqStatus) begin
      setup_merged = apb_req_i.pwdata & strb_mask;
    end else begin
      setup_merged = (setup_read & ~strb_mask) | (apb_req_i.pwdata & strb_mask);
    end
  end

  always_comb begin
    setup_refused = 1'b0;
    if (setup_sel == SelNone) begin
      setup_refused = 1'b1;
    end else if (apb_req_i.pwrite) begin
      if (is_read_only(setup_sel)) begin
        setup_refused = 1'b1;
      end else if (setup_sel == SelCfg) begin
        setup_refused = !cfg_valid;
      end else if (setup_sel == SelDescPush) begin
        setup_refused = !desc_word_valid(
          apb_req_i.pwdata[DescFragBitsLsb+:DescFragBitsWidth],
          apb_req_i.pwdata[DescFirstLsb],
          apb_req_i.pwdata[DescRestartLsb],
          apb_req_i.pstrb
        );
      end
    end
  end

  // ===========================================================================
  // Access phase
  // ===========================================================================

  reg_sel_t acc_sel_q;
  logic     acc_write_q;
  word_t    acc_word_q;
  logic     acc_refused_q;
  logic     acc_setup_q;
  word_t    rdata_q;
  logic     refused;
  logic     commit;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      acc_sel_q     <= SelNone;
      acc_write_q   <= 1'b0;
      acc_refused_q <= 1'b0;
    end else if (setup) begin
      acc_sel_q     <= setup_sel;
      acc_write_q   <= apb_req_i.pwrite;
      acc_refused_q <= setup_refused;
    end
  end

  always_ff @(posedge pclk_i) begin
    if (setup) begin
      acc_word_q <= apb_req_i.pwrite ? setup_merged : '0;
      rdata_q    <= apb_req_i.pwrite ? '0 : setup_read;
    end
  end

  // A setup phase seen while the block was still in reset leaves no record, so
  // its access phase is refused instead of completing without effect
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      acc_setup_q <= 1'b0;
    end else begin
      acc_setup_q <= setup;
    end
  end

  // Lock and FIFO state may move between the phases, so they are checked here
  always_comb begin
    refused = acc_refused_q || !acc_setup_q;
    if (acc_write_q && acc_sel_q == SelCfg && cfg_locked) begin
      refused = 1'b1;
    end
    if (acc_write_q && acc_sel_q == SelDescPush && (desc_full_i || desc_rst_i)) begin
      refused = 1'b1;
    end
  end

  assign commit = access & acc_write_q & ~refused;

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.prdata  = rdata_q;
    apb_rsp_o.pready  = 1'b1;
    apb_rsp_o.pslverr = access & refused;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                           abort_toggle_q;
  logic                           fir_reload_toggle_q;
  logic                           cnt_clear_toggle_q;
  logic      [ReadCountWidth-1:0] reads_pushed_q;
  logic      [      IrqWidth-1:0] irq_status_d;
  logic      [      IrqWidth-1:0] irq_events;
  logic                           irq_q;
  rfl_desc_t                      commit_desc;
  logic                           cfg_write;

  always_comb begin
    commit_desc           = '0;
    commit_desc.frag_bits = acc_word_q[DescFragBitsLsb+:DescFragBitsWidth];
    commit_desc.first     = acc_word_q[DescFirstLsb];
    commit_desc.last      = acc_word_q[DescLastLsb];
    commit_desc.restart   = acc_word_q[DescRestartLsb];
  end

  // Configuration
  assign cfg_write = commit & (acc_sel_q == SelCfg);

  rfl_regs_cfg #(
      .Cfg(Cfg)
  ) u_cfg (
      .pclk_i        (pclk_i),
      .prst_ni       (prst_ni),
      .setup_i       (setup),
      .addr_i        (addr),
      .hit_o         (cfg_hit),
      .read_o        (cfg_read),
      .merged_i      (setup_merged),
      .merged_valid_o(cfg_valid),
      .write_i       (cfg_write),
      .word_i        (acc_word_q),
      .cfg_o         (cfg_o)
  );

  // Control
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      enable_q            <= 1'b0;
      abort_toggle_q      <= 1'b0;
      fir_reload_toggle_q <= 1'b0;
      cnt_clear_toggle_q  <= 1'b0;
      irq_enable_q        <= '0;
    end else if (commit) begin
      if (acc_sel_q == SelCtrl) begin
        enable_q            <= acc_word_q[CtrlEnableLsb];
        abort_toggle_q      <= abort_toggle_q ^ acc_word_q[CtrlAbortLsb];
        fir_reload_toggle_q <= fir_reload_toggle_q ^ acc_word_q[CtrlFirReloadLsb];
        cnt_clear_toggle_q  <= cnt_clear_toggle_q ^ acc_word_q[CtrlCntClearLsb];
      end
      if (acc_sel_q == SelIrqEnable) begin
        irq_enable_q <= acc_word_q[IrqWidth-1:0];
      end
    end
  end

  // Interrupts, a new event wins over a clear in the same cycle
  always_comb begin
    irq_events                 = '0;
    irq_events[IrqReadDone]    = snapshot_i.events.read_done;
    irq_events[IrqNoDesc]      = snapshot_i.events.no_desc;
    irq_events[IrqDiscard]     = snapshot_i.events.discard;
    irq_events[IrqSyncTimeout] = snapshot_i.events.sync_timeout;
    irq_events[IrqRgDrop]      = snapshot_i.events.rg_drop;
    irq_events[IrqTa]          = snapshot_i.events.ta;
    irq_events[IrqOverflow]    = snapshot_i.events.overflow;
    irq_events[IrqRateErr]     = snapshot_i.events.rate_err;
    irq_events[IrqAbort]       = snapshot_i.events.cmd_abort;
  end

  always_comb begin
    irq_status_d = irq_status_q;
    if (commit && acc_sel_q == SelIrqStatus) begin
      irq_status_d = irq_status_d & ~acc_word_q[IrqWidth-1:0];
    end
    if (snapshot_update_i) begin
      irq_status_d = irq_status_d | irq_events;
    end
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  // Configuration lock
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      reads_pushed_q <= '0;
    end else if (desc_rst_i) begin
      reads_pushed_q <= '0;
    end else if (commit && acc_sel_q == SelDescPush && commit_desc.first) begin
      reads_pushed_q <= reads_pushed_q + ReadCountWidth'(1'b1);
    end
  end

  assign cfg_locked          = reads_pushed_q != snapshot_i.reads_finished;

  assign desc_push_o         = commit & (acc_sel_q == SelDescPush);
  assign desc_o              = commit_desc;
  assign enable_o            = enable_q;
  assign abort_toggle_o      = abort_toggle_q;
  assign fir_reload_toggle_o = fir_reload_toggle_q;
  assign cnt_clear_toggle_o  = cnt_clear_toggle_q;
  assign irq_o               = irq_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if ((Lanes & (Lanes - 1)) != 0 || Taps > MaxTaps) begin : gen_build_check
    $error("lanes must be a power of two and taps at most MaxTaps");
  end

  // The reset disables the properties, which is not a second reset path
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge pclk_i) disable iff (!prst_ni) access |-> $past(setup))
  else $error("APB access phase without a setup phase");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) setup |=> access)
  else $error("APB setup phase not followed by its access phase");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) access |-> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ))
  else $error("APB request changed between setup and access");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) !access |-> !apb_rsp_o.pslverr)
  else $error("PSLVERR outside an access phase");

  assert property (@(posedge pclk_i) disable iff (!prst_ni)
                   desc_push_o |-> !desc_full_i && !desc_rst_i)
  else $error("descriptor pushed into a full or resetting FIFO");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) commit && acc_sel_q == SelCfg |-> !cfg_locked)
  else $error("configuration written while locked");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
