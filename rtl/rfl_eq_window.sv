// =============================================================================
// rfl_eq_window.sv : equalizer sample history and window
// =============================================================================

module rfl_eq_window
  import rfl_pkg::*;
#(
    parameter  int unsigned Lanes     = 8,
    parameter  int unsigned Taps      = 12,
    localparam int unsigned HistLen   = Taps - 1,
    localparam int unsigned WindowLen = Lanes + HistLen
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic [    Lanes-1:0][SampleWidth-1:0] data_i,
    output logic [WindowLen-1:0][SampleWidth-1:0] window_o
);

  // window_o[HistLen + l] is lane l of the input word, lower indices are older samples
  logic [HistLen-1:0][SampleWidth-1:0] hist_q;

  for (genvar j = 0; j < WindowLen; j++) begin : g_window
    if (j < HistLen) begin : g_hist
      assign window_o[j] = hist_q[j];
    end else begin : g_word
      assign window_o[j] = data_i[j-HistLen];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
    end else if (valid_i) begin
      for (int unsigned j = 0; j < HistLen; j++) begin
        hist_q[j] <= window_o[j+Lanes];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_hist_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |=> $stable(hist_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
