// =============================================================================
// rfl_tb_gain_probe.sv : frontend gain per word of a fragment
// =============================================================================

module rfl_tb_gain_probe
  import rfl_pkg::*;
  import rfl_tb_pkg::*;
#(
    parameter  int unsigned Lanes     = 8,
    localparam int unsigned FracWidth = 12,
    localparam int unsigned AccWidth  = GainWidth + FracWidth
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input rfl_seq_side_t                            side_i,
    input logic          [AccWidth-1:0]             gain_acc,
    input logic                                     eq_valid,
    input rfl_side_t                                eq_side,
    input logic          [   Lanes-1:0][YWidth-1:0] eq_yhat,
    input logic          [   Lanes-1:0][YWidth-1:0] eq_err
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
      rfl_tb_gain_log::add(int'(gain), side_i.pre);
      active <= 1'b1;
    end else if (side_i.rg && active) begin
      rfl_tb_gain_log::add(int'(gain), side_i.pre);
    end else begin
      active <= 1'b0;
    end
  end

  // ===========================================================================
  // Equalizer output of each fragment
  // ===========================================================================

  // y = yhat + e of every valid feedback word from the fragment's rise word on,
  // in the same lane order as the timing probe's interpolants
  bit level_active;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_active <= 1'b0;
    end else if (eq_valid && eq_side.rg) begin
      if (eq_side.rise) begin
        rfl_tb_gain_log::start_level_fragment();
        level_active <= 1'b1;
      end
      if (eq_side.rise || level_active) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          rfl_tb_gain_log::add_y(int'($signed(eq_yhat[l])) + int'($signed(eq_err[l])));
        end
      end
    end else if (!eq_side.rg) begin
      level_active <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_gain_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_i.rg |-> !$isunknown(gain))
  else $error("gain probe: gain unknown inside a fragment");

  a_pre_in_fragment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_i.pre |-> side_i.rg)
  else $error("gain probe: pre set outside a fragment");

endmodule
