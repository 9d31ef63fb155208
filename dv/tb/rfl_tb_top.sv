// =============================================================================
// rfl_tb_top.sv : top-level testbench of rfl_rdc
// =============================================================================

module rfl_tb_top #(
    parameter int LANES = 8,
    parameter int TAPS  = 12,
    parameter int DEPTH = 32
);

  timeunit 1ps; timeprecision 1ps;

  import rfl_pkg::*;
  import rfl_tb_pkg::*;

  localparam rfl_cfg_t Cfg = rfl_cfg_make(LANES, TAPS, DEPTH);

  typedef struct packed {
    logic                           tvalid;
    logic [LANES-1:0][LlrWidth-1:0] tdata;
    logic                           tlast;
    logic [TuserWidth-1:0]          tuser;
  } axis_req_t;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  localparam int ClkHalf = 1250;
  localparam int PclkPeriod = 9700;

  logic clk;
  logic pclk;

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  // +pclk_ps sets the pclk period, an odd period with the longer low phase
  initial begin
    int period;
    int high;
    if (!$value$plusargs("pclk_ps=%d", period)) period = PclkPeriod;
    high = period / 2;
    pclk = 1'b0;
    #(1733);
    forever begin
      #(period - high) pclk = 1'b1;
      #(high) pclk = 1'b0;
    end
  end

  // ===========================================================================
  // Interfaces
  // ===========================================================================

  rfl_tb_afe_if afe_if (.clk(clk));
  rfl_tb_apb_if apb_if (.pclk(pclk));
  rfl_tb_axis_if axis_if (.clk(clk));
  rfl_tb_rst_if rst_if ();

  // Both resets fall after time zero, so asynchronous resets see an edge
  initial begin
    rst_if.rst_n   = 1'b1;
    rst_if.presetn = 1'b1;
    #(100);
    rst_if.rst_n   = 1'b0;
    rst_if.presetn = 1'b0;
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  rfl_apb_req_t  apb_req;
  rfl_apb_rsp_t  apb_rsp;
  axis_req_t     axis_req;
  rfl_axis_rsp_t axis_rsp;
  logic          irq;

  always_comb begin
    apb_req.paddr   = apb_if.paddr;
    apb_req.pprot   = apb_if.pprot;
    apb_req.psel    = apb_if.psel;
    apb_req.penable = apb_if.penable;
    apb_req.pwrite  = apb_if.pwrite;
    apb_req.pwdata  = apb_if.pwdata;
    apb_req.pstrb   = apb_if.pstrb;
    axis_rsp.tready = axis_if.tready;
  end

  assign apb_if.prdata  = apb_rsp.prdata;
  assign apb_if.pready  = apb_rsp.pready;
  assign apb_if.pslverr = apb_rsp.pslverr;
  assign apb_if.irq     = irq;

  assign axis_if.tvalid = axis_req.tvalid;
  assign axis_if.tlast  = axis_req.tlast;
  assign axis_if.tuser  = axis_req.tuser;

  always_comb begin
    axis_if.tdata            = '0;
    axis_if.tdata[LANES-1:0] = axis_req.tdata;
  end

  if (LANES == 8) begin : g_default_types
    rfl_axis_req_t axis_req_default;

    assign axis_req = axis_req_default;

    rfl_rdc #(
        .Cfg(Cfg)
    ) u_dut (
        .clk_i     (clk),
        .rst_ni    (rst_if.rst_n),
        .adc_i     (afe_if.adc[LANES-1:0]),
        .rd_gate_i (afe_if.rd_gate),
        .axis_req_o(axis_req_default),
        .axis_rsp_i(axis_rsp),
        .pclk_i    (pclk),
        .presetn_ni(rst_if.presetn),
        .apb_req_i (apb_req),
        .apb_rsp_o (apb_rsp),
        .irq_o     (irq)
    );
  end else begin : g_narrow_types
    rfl_rdc #(
        .Cfg       (Cfg),
        .axis_req_t(axis_req_t)
    ) u_dut (
        .clk_i     (clk),
        .rst_ni    (rst_if.rst_n),
        .adc_i     (afe_if.adc[LANES-1:0]),
        .rd_gate_i (afe_if.rd_gate),
        .axis_req_o(axis_req),
        .axis_rsp_i(axis_rsp),
        .pclk_i    (pclk),
        .presetn_ni(rst_if.presetn),
        .apb_req_i (apb_req),
        .apb_rsp_o (apb_rsp),
        .irq_o     (irq)
    );
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    rfl_tb_env env;
    string     path;
    env = new(apb_if, rst_if, afe_if, axis_if, LANES, TAPS, DEPTH);
    if ($value$plusargs("plan=%s", path)) begin
      env.plan(path);
      $finish;
    end else if ($value$plusargs("run=%s", path)) begin
      env.run(path);
    end else begin
      $fatal(1, "+plan=<file> or +run=<prefix> is required");
    end
  end

endmodule

bind rfl_rdc rfl_tb_port_sva #(
    .Lanes(Cfg.lanes)
) u_port_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .pclk_i    (pclk_i),
    .presetn_ni(presetn_ni),
    .tvalid    (axis_req_o.tvalid),
    .tready    (axis_rsp_i.tready),
    .tdata     (axis_req_o.tdata),
    .tlast     (axis_req_o.tlast),
    .tuser     (axis_req_o.tuser),
    .psel      (apb_req_i.psel),
    .penable   (apb_req_i.penable),
    .pwrite    (apb_req_i.pwrite),
    .paddr     (apb_req_i.paddr),
    .pwdata    (apb_req_i.pwdata),
    .pready    (apb_rsp_o.pready),
    .pslverr   (apb_rsp_o.pslverr),
    .irq       (irq_o)
);

bind rfl_timing rfl_tb_timing_probe #(
    .Lanes(Cfg.lanes)
) u_timing_probe (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .word_valid(word_valid),
    .word_side (word_side),
    .inst_valid(inst_valid),
    .inst_base (inst_base),
    .inst_mu   (inst_mu)
);

bind rfl_framer rfl_tb_mark_probe #(
    .Lanes(Cfg.lanes)
) u_mark_probe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .llr_i  (llr_i),
    .side_i (side_i)
);

bind rfl_frontend rfl_tb_gain_probe #(
    .Lanes(Cfg.lanes)
) u_gain_probe (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .side_i  (side_i),
    .gain_acc(gain_acc_q),
    .eq_valid(eq_valid_i),
    .eq_side (eq_side_i),
    .eq_yhat (eq_yhat_i),
    .eq_err  (eq_err_i)
);
