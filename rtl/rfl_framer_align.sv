// =============================================================================
// rfl_framer_align.sv : two-word aligner for data beats
// =============================================================================

module rfl_framer_align
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault,
    localparam int unsigned LaneIndexWidth = unsigned'($clog2(Cfg.lanes))
) (
    input  logic [     Cfg.lanes-1:0][LlrWidth-1:0] previous_i,
    input  logic                                    previous_ta_i,
    input  logic [     Cfg.lanes-1:0][LlrWidth-1:0] current_i,
    input  logic                                    current_ta_i,
    input  logic [LaneIndexWidth-1:0]               mark_lane_i,
    input  logic                                    erase_enable_i,
    output logic [     Cfg.lanes-1:0][LlrWidth-1:0] beat_o,
    output logic [     Cfg.lanes-1:0]               erase_o,
    output logic                                    ta_o
);

  localparam int unsigned Lanes = Cfg.lanes;

  // ===========================================================================
  // Lane select
  // ===========================================================================

  // Beat lane i is bit mark_lane + 1 + i of the pair {current, previous}
  logic [2*Lanes-1:0][LlrWidth-1:0] pair;

  assign pair[2*Lanes-1:Lanes] = current_i;
  assign pair[Lanes-1:0]       = previous_i;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      beat_o[i]  = '0;
      erase_o[i] = 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (mark_lane_i == LaneIndexWidth'(lane)) begin
          beat_o[i]  = pair[lane+1+i];
          erase_o[i] = erase_enable_i && ((lane + 1 + i < Lanes) ? previous_ta_i : current_ta_i);
        end
      end
    end
  end

  // ===========================================================================
  // Sector TA contribution
  // ===========================================================================

  assign ta_o = current_ta_i || (previous_ta_i && (mark_lane_i != LaneIndexWidth'(Lanes - 1)));

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (erase_o != '0) begin
      assert (ta_o);
    end
  end
`endif

endmodule
