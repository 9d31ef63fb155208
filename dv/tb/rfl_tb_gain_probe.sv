// =============================================================================
// rfl_tb_gain_probe.sv : frontend gain per word of a fragment
// =============================================================================

module rfl_tb_gain_probe
  import rfl_pkg::*;
  import rfl_tb_pkg::*;
#(
  localparam int unsigned FracWidth = 12,
  localparam int unsigned AccWidth = GainWidth + FracWidth
) (
  input logic                clk_i,
  input logic                rst_ni,
  input rfl_side_t           side_i,
  input logic [AccWidth-1:0] gain_acc
);

  // ===========================================================================
  // Gain of each word
  // ===========================================================================

  // The 4.8 gain sits above the accumulator's fraction bits
  logic [GainWidth-1:0] gain;

  assign gain = gain_acc[AccWidth-1:FracWidth];

  // Words enter the frontend every cycle, so the log holds one entry per clock
  // from the rise word until the gate falls
  bit active;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= 1'b0;
    end else if (side_i.rg && side_i.rise) begin
      rfl_tb_gain_log::start_fragment();
      rfl_tb_gain_log::add(int'(gain), side_i.pre, side_i.ta);
      active <= 1'b1;
    end else if (side_i.rg && active) begin
      rfl_tb_gain_log::add(int'(gain), side_i.pre, side_i.ta);
    end else begin
      active <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_gain_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    side_i.rg |-> !$isunknown(gain))
    else $error("gain probe: gain unknown inside a fragment");

  a_pre_in_fragment: assert property (@(posedge clk_i) disable iff (!rst_ni)
    side_i.pre |-> side_i.rg)
    else $error("gain probe: pre set outside a fragment");

endmodule
