// =============================================================================
// rfl_tb_if.sv : testbench interfaces for the AFE, APB and AXIS ports
// =============================================================================

// =============================================================================
// ADC samples and read gate
// =============================================================================

interface rfl_tb_afe_if (
    input logic clk
);
  timeunit 1ps; timeprecision 1ps;

  logic [7:0][5:0] adc;
  logic            rd_gate;
endinterface

// =============================================================================
// APB4 requester side
// =============================================================================

interface rfl_tb_apb_if (
    input logic pclk
);
  timeunit 1ps; timeprecision 1ps;

  logic [11:0] paddr;
  logic [ 2:0] pprot;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

// =============================================================================
// AXI4-Stream sink side
// =============================================================================

interface rfl_tb_axis_if (
    input logic clk
);
  timeunit 1ps; timeprecision 1ps;

  logic            tvalid;
  logic [7:0][5:0] tdata;
  logic            tlast;
  logic [3:0]      tuser;
  logic            tready;
endinterface

// =============================================================================
// Resets
// =============================================================================

interface rfl_tb_rst_if;
  timeunit 1ps; timeprecision 1ps;

  logic rst_n;
  logic presetn;
endinterface
