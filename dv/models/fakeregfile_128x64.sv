// =============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 128x64 register file
// =============================================================================

module fakeregfile_128x64 #(
    localparam int unsigned Words     = 128,
    localparam int unsigned Bits      = 64,
    localparam int unsigned AddrWidth = 7
) (
    output logic [     Bits-1:0] rdata_out,
    input  logic [AddrWidth-1:0] raddr_in,
    input  logic                 ren_in,
    input  logic [     Bits-1:0] wdata_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic                 wen_in,
    input  logic [     Bits-1:0] wmask_in,
    input  logic                 rclk,
    input  logic                 wclk
);

  logic [Bits-1:0] mem[Words];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // The macro drives unknown data after a cycle without a read
  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : 'x;
  end

endmodule
