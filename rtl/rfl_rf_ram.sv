// =============================================================================
// rfl_rf_ram.sv : one-read one-write register-file RAM wrapper
// =============================================================================

module rfl_rf_ram #(
    parameter  int unsigned Depth     = 32,
    parameter  int unsigned Width     = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    // Reset of the port's driver, used only by the assertions
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  // ===========================================================================
  // ASAP7 fakeregfile macros, tiled in width
  // ===========================================================================

  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Tiles = (Width + MacroWidth - 1) / MacroWidth;

  logic [MacroAddrWidth-1:0] waddr_macro;
  logic [MacroAddrWidth-1:0] raddr_macro;

  if (MacroAddrWidth > AddrWidth) begin : g_addr_pad
    assign waddr_macro = {{(MacroAddrWidth - AddrWidth) {1'b0}}, waddr_i};
    assign raddr_macro = {{(MacroAddrWidth - AddrWidth) {1'b0}}, raddr_i};
  end else begin : g_addr
    assign waddr_macro = waddr_i;
    assign raddr_macro = raddr_i;
  end

  for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
    localparam int unsigned Low = tile * MacroWidth;
    localparam int unsigned Bits = (Width - Low < MacroWidth) ? Width - Low : MacroWidth;

    logic [MacroWidth-1:0] tile_wdata;
    // verilator lint_off UNUSEDSIGNAL
    // Columns of the last macro beyond the RAM width are left unread
    logic [MacroWidth-1:0] tile_rdata;
    // verilator lint_on UNUSEDSIGNAL

    if (Bits < MacroWidth) begin : g_pad
      assign tile_wdata = {{(MacroWidth - Bits) {1'b0}}, wdata_i[Low+:Bits]};
    end else begin : g_full
      assign tile_wdata = wdata_i[Low+:Bits];
    end
    assign rdata_o[Low+:Bits] = tile_rdata[Bits-1:0];

    if (MacroDepth == 32) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rdata_out(tile_rdata),
          .raddr_in (raddr_macro),
          .ren_in   (re_i),
          .wdata_in (tile_wdata),
          .waddr_in (waddr_macro),
          .wen_in   (we_i),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .wclk     (clk_i)
      );
    end else if (MacroDepth == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rdata_out(tile_rdata),
          .raddr_in (raddr_macro),
          .ren_in   (re_i),
          .wdata_in (tile_wdata),
          .waddr_in (waddr_macro),
          .wen_in   (we_i),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .wclk     (clk_i)
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rdata_out(tile_rdata),
          .raddr_in (raddr_macro),
          .ren_in   (re_i),
          .wdata_in (tile_wdata),
          .waddr_in (waddr_macro),
          .wen_in   (we_i),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .wclk     (clk_i)
      );
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2 && 2 ** AddrWidth == Depth)
    else $fatal(1, "rfl_rf_ram depth must be a power of two");
    assert (Depth <= 128 && Depth * Width > 0)
    else $fatal(1, "rfl_rf_ram depth above the largest register-file macro");
  end

  // A read of the address written in the same cycle returns undefined data
  //
  // The check is off while the driver is in reset. A driver whose reset
  // comes through a synchronizer that powers up low sees no reset edge, so
  // in simulation its flops keep their random initial values until the
  // first clock edge resets them, and the ports at that edge are random. In
  // silicon the reset level holds those flops, so this is not a hazard.
  property p_no_read_during_write;
    @(posedge clk_i) disable iff (!rst_ni) !(we_i && re_i && waddr_i == raddr_i);
  endproperty
  a_no_read_during_write :
  assert property (p_no_read_during_write)
  else $error("rfl_rf_ram read and write of one address in one cycle");
`endif

endmodule
