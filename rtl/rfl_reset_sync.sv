// =============================================================================
// rfl_reset_sync.sv : reset synchronizer, asynchronous assert
// =============================================================================

module rfl_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // Assertions throughout the block use the released reset in disable iff,
  // which Verilator reports against this register as a synchronous use
  // verilator lint_off SYNCASYNCNET
  logic [Stages-1:0] stage_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = stage_q[Stages-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reset disables the properties, which is not a second reset path
  // verilator lint_off SYNCASYNCNET
  if (Stages < 2) begin : gen_stages_check
    $error("rfl_reset_sync needs at least two stages");
  end

  // Release only after Stages edges with the input high
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, Stages))
  else $error("reset released early");

  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("reset not asserted with its input");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
