// =============================================================================
// rfl_gls_reset_tb.sv : netlist leaves reset from X
// =============================================================================

// Icarus does not parse the named struct literal of rfl_pkg, so the port
// fields are given here as bit positions of the flattened netlist ports.
module rfl_gls_reset_tb;

  timeunit 1ps; timeprecision 1ps;

  // ===========================================================================
  // Port layout
  // ===========================================================================

  localparam int AdcBits = 48;
  localparam int AxisReqBits = 54;
  localparam int ApbReqBits = 54;
  localparam int ApbRspBits = 34;

  localparam int TvalidBit = 53;
  localparam int TdataHigh = 52;
  localparam int TdataLow = 5;
  localparam int TlastBit = 4;
  localparam int TuserHigh = 3;

  localparam int PaddrLow = 42;
  localparam int PaddrWidth = 12;
  localparam int PselBit = 38;
  localparam int PenableBit = 37;
  localparam int PwriteBit = 36;

  localparam int PrdataHigh = 33;
  localparam int PrdataLow = 2;
  localparam int PreadyBit = 1;
  localparam int PslverrBit = 0;

  localparam logic [31:0] IdValue = 32'h5246_4C01;
  localparam logic [PaddrWidth-1:0] IdAddr = 12'h000;

  // ===========================================================================
  // Clocks and run length
  // ===========================================================================

  localparam int ClkHalf = 1250;
  localparam int PclkHalf = 4850;
  localparam int ResetStart = 1000;
  localparam int ResetClocks = 8;
  localparam int SettleClocks = 256;
  localparam int WatchClocks = 64;

  logic clk;
  logic pclk;

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(1733);
    forever #(PclkHalf) pclk = ~pclk;
  end

  // ===========================================================================
  // Netlist
  // ===========================================================================

  logic                   rst_n;
  logic                   presetn;
  logic [    AdcBits-1:0] adc;
  logic                   rd_gate;
  logic [AxisReqBits-1:0] axis_req;
  logic                   axis_tready;
  logic [ ApbReqBits-1:0] apb_req;
  logic [ ApbRspBits-1:0] apb_rsp;
  logic                   irq;

  rfl_rdc u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .adc_i     (adc),
      .rd_gate_i (rd_gate),
      .axis_req_o(axis_req),
      .axis_rsp_i(axis_tready),
      .pclk_i    (pclk),
      .presetn_ni(presetn),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .irq_o     (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  localparam int Controls = 9;

  logic  [Controls-1:0] control;
  string                control_name[Controls];
  int                   known_at    [Controls];

  assign control = {
    axis_req[TvalidBit],
    axis_req[TlastBit],
    axis_req[TuserHigh:0],
    apb_rsp[PreadyBit],
    apb_rsp[PslverrBit],
    irq
  };

  initial begin
    control_name = '{
        "tvalid",
        "tlast",
        "tuser[3]",
        "tuser[2]",
        "tuser[1]",
        "tuser[0]",
        "pready",
        "pslverr",
        "irq"
    };
    foreach (known_at[i]) known_at[i] = -1;
  end

  function automatic bit is_known(logic value);
    return value === 1'b0 || value === 1'b1;
  endfunction

  function automatic int unknown_bits(logic [63:0] value, int width);
    int count;
    count = 0;
    for (int i = 0; i < width; i++) if (!is_known(value[i])) count++;
    return count;
  endfunction

  // First clk cycle after reset assertion from which each control bit stayed
  // known, -1 while it is unknown
  int cycle;
  bit counting;

  initial begin
    counting = 1'b0;
    cycle    = 0;
  end

  always @(negedge clk) begin
    if (counting) begin
      cycle++;
      for (int i = 0; i < Controls; i++) begin
        if (!is_known(control[Controls-1-i])) known_at[i] = -1;
        else if (known_at[i] < 0) known_at[i] = cycle;
      end
    end
  end

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  int errors;

  task automatic fail(string message);
    $display("ERROR %0t: %s", $time, message);
    errors++;
  endtask

  task automatic apb_read(input logic [PaddrWidth-1:0] addr, output logic [31:0] data,
                          output logic slverr);
    @(negedge pclk);
    apb_req[PaddrLow+:PaddrWidth] = addr;
    apb_req[PwriteBit]            = 1'b0;
    apb_req[PselBit]              = 1'b1;
    @(negedge pclk);
    apb_req[PenableBit] = 1'b1;
    @(posedge pclk);
    while (apb_rsp[PreadyBit] !== 1'b1) @(posedge pclk);
    data   = apb_rsp[PrdataHigh:PrdataLow];
    slverr = apb_rsp[PslverrBit];
    @(negedge pclk);
    apb_req[PselBit]    = 1'b0;
    apb_req[PenableBit] = 1'b0;
  endtask

  initial begin
    logic [31:0] id;
    logic        id_slverr;
    int          tdata_unknown;
    int          prdata_unknown;
    int          unknown_clocks [Controls];

    errors = 0;
    foreach (unknown_clocks[i]) unknown_clocks[i] = 0;

    // Inputs idle from time zero, resets unknown until ResetStart
    rst_n       = 1'bx;
    presetn     = 1'bx;
    adc         = '0;
    rd_gate     = 1'b0;
    axis_tready = 1'b1;
    apb_req     = '0;

    #(ResetStart);
    rst_n    = 1'b0;
    presetn  = 1'b0;
    counting = 1'b1;
    repeat (ResetClocks) @(posedge clk);
    repeat (ResetClocks) @(posedge pclk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge pclk);
    presetn = 1'b1;
    $display("resets released at clk cycle %0d", cycle);

    repeat (SettleClocks) @(posedge clk);

    // Every control bit known on every clk edge of the window
    repeat (WatchClocks) begin
      @(negedge clk);
      for (int i = 0; i < Controls; i++) if (!is_known(control[Controls-1-i])) unknown_clocks[i]++;
    end
    for (int i = 0; i < Controls; i++)
    if (unknown_clocks[i] != 0)
      fail($sformatf(
           "%s unknown on %0d of %0d clocks after reset",
           control_name[i],
           unknown_clocks[i],
           WatchClocks
           ));

    // Values the interface defines after reset
    if (axis_req[TvalidBit] !== 1'b0) fail("tvalid is not low after reset");
    if (apb_rsp[PreadyBit] !== 1'b1) fail("pready is not high after reset");
    if (irq !== 1'b0) fail("irq is not low after reset");

    for (int i = 0; i < Controls; i++)
    $display(
        "control %-9s = %b, known from clk cycle %0d of reset",
        control_name[i],
        control[Controls-1-i],
        known_at[i]
    );

    tdata_unknown  = unknown_bits(64'(axis_req[TdataHigh:TdataLow]), TdataHigh - TdataLow + 1);
    prdata_unknown = unknown_bits(64'(apb_rsp[PrdataHigh:PrdataLow]), PrdataHigh - PrdataLow + 1);
    $display("data tdata  = %h, %0d unknown bits", axis_req[TdataHigh:TdataLow], tdata_unknown);
    $display("data prdata = %h, %0d unknown bits", apb_rsp[PrdataHigh:PrdataLow], prdata_unknown);

    // First access after reset reads the identifier
    apb_read(IdAddr, id, id_slverr);
    $display("ID read %h, pslverr %b", id, id_slverr);
    if (id !== IdValue || id_slverr !== 1'b0)
      fail($sformatf("ID reads %h with pslverr %b, expected %h", id, id_slverr, IdValue));

    $display("simulated %0d clk cycles, %0d pclk cycles", $time / (2 * ClkHalf),
             $time / (2 * PclkHalf));
    if (errors == 0) $display("GLS RESET PASSED");
    else $display("GLS RESET FAILED: %0d errors", errors);
    $finish;
  end

endmodule
