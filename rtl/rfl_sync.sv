// =============================================================================
// rfl_sync.sv : multi-flop synchronizer for levels
// =============================================================================

module rfl_sync #(
    parameter int unsigned             Width      = 1,
    parameter int unsigned             Stages     = 2,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        stage_q[stage] <= ResetValue;
      end
    end else begin
      stage_q[0] <= d_i;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign q_o = stage_q[Stages-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (Stages < 2) begin : gen_stages_check
    $error("rfl_sync needs at least two stages");
  end
`endif

endmodule
