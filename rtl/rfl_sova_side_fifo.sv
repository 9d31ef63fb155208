// =============================================================================
// rfl_sova_side_fifo.sv : order-matched sideband FIFO beside the engines
// =============================================================================

module rfl_sova_side_fifo
  import rfl_pkg::*;
  import rfl_sova_pkg::*;
#(
    parameter  int unsigned Depth     = 32,
    localparam int unsigned PtrWidth  = $clog2(Depth * SidePack) + 1,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      push_i,
    input  rfl_side_t side_i,
    input  logic      pop_i,
    output rfl_side_t side_o
);

  localparam int unsigned LaneWidth = $clog2(SidePack);

  // ===========================================================================
  // Pointers
  // ===========================================================================

  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entries of eight sidebands
  // ===========================================================================

  localparam int unsigned SideWidth = $bits(rfl_side_t);

  typedef rfl_side_t [SidePack-1:0] entry_t;

  rfl_side_t [          SidePack-2:0] gather_q;
  entry_t                             entry;
  logic      [SidePack*SideWidth-1:0] entry_wdata;
  logic      [SidePack*SideWidth-1:0] entry_rdata;
  logic      [         LaneWidth-1:0] write_lane;
  logic      [         LaneWidth-1:0] read_lane_q;

  assign write_lane = write_ptr_q[LaneWidth-1:0];

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      for (int unsigned l = 0; l + 2 < SidePack; l++) begin
        gather_q[l] <= gather_q[l+1];
      end
      gather_q[SidePack-2] <= side_i;
    end
    if (pop_i) begin
      read_lane_q <= read_ptr_q[LaneWidth-1:0];
    end
  end

  rfl_rf_ram #(
      .Depth(Depth),
      .Width(SidePack * SideWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i && write_lane == LaneWidth'(SidePack - 1)),
      .waddr_i(write_ptr_q[LaneWidth+:AddrWidth]),
      .wdata_i(entry_wdata),
      .re_i   (pop_i),
      .raddr_i(read_ptr_q[LaneWidth+:AddrWidth]),
      .rdata_o(entry_rdata)
  );

  assign entry_wdata = {side_i, gather_q};
  assign entry       = entry_t'(entry_rdata);

  assign side_o      = entry[read_lane_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [PtrWidth-1:0] level;

  assign level = write_ptr_q - read_ptr_q;

  // A sideband can leave only once its whole entry has been written
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_i |-> level >= PtrWidth'(SidePack) - PtrWidth'(read_ptr_q[LaneWidth-1:0]))
  else $error("sideband popped before its entry was written");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i |-> level < PtrWidth'((Depth - 1) * SidePack))
  else $error("sideband FIFO overflow");
`endif

endmodule
