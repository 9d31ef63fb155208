// =============================================================================
// rfl_tb_mark_probe.sv : hard decisions at the framer input
// =============================================================================

module rfl_tb_mark_probe
  import rfl_pkg::*;
  import rfl_tb_pkg::*;
#(
    parameter int unsigned Lanes = 8
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                valid_i,
    input logic      [Lanes-1:0][LlrWidth-1:0] llr_i,
    input rfl_side_t                           side_i
);

  // A negative LLR is a decided 1
  always @(posedge clk_i) begin
    if (rst_ni && valid_i && side_i.rg) begin
      if (side_i.rise) rfl_tb_mark_log::start_fragment();
      for (int k = 0; k < int'(Lanes); k++) rfl_tb_mark_log::add(llr_i[k][LlrWidth-1]);
    end
  end

endmodule
