// =============================================================================
// rfl_sp_ram.sv : single-port RAM tiled from fakeram7_2048x39 macros
// =============================================================================

module rfl_sp_ram #(
    parameter int unsigned Width     = 96,
    parameter int unsigned Depth     = 5120,
    parameter int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    // Reset also disables the concurrent assertions
    // verilator lint_off SYNCASYNCNET
    input  logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // ===========================================================================
  // Tiling
  // ===========================================================================

  localparam int unsigned MacroWidth = 39;
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroAddrWidth = 11;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned TileWidth = Columns * MacroWidth;

  logic [ RowWidth-1:0]                row;
  logic [ RowWidth-1:0]                row_q;
  logic [TileWidth-1:0]                wdata_tile;
  logic [     Rows-1:0][TileWidth-1:0] rdata_row;

  if (Rows > 1) begin : gen_row_decode
    assign row = RowWidth'(addr_i >> MacroAddrWidth);
  end else begin : gen_row_single
    assign row = '0;
  end

  assign wdata_tile = TileWidth'(wdata_i);

  // ===========================================================================
  // Macros
  // ===========================================================================

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    for (genvar c = 0; c < Columns; c++) begin : gen_column
      fakeram7_2048x39 u_macro (
          .rd_out (rdata_row[r][c*MacroWidth+:MacroWidth]),
          .addr_in(addr_i[MacroAddrWidth-1:0]),
          .we_in  (we_i),
          .wd_in  (wdata_tile[c*MacroWidth+:MacroWidth]),
          .clk    (clk_i),
          .ce_in  (ce_i && (row == RowWidth'(r)))
      );
    end
  end

  // ===========================================================================
  // Read row select
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (ce_i && !we_i) begin
      row_q <= row;
    end
  end

  assign rdata_o = rdata_row[row_q][Width-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ce_i || ({1'b0, addr_i} < (AddrWidth + 1)'(Depth)));
`endif

endmodule
