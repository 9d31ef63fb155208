// =============================================================================
// rfl_gls_fir_check.sv : FIR output check from the equalizer ports
// =============================================================================

// The testbench check takes the trim of each input word from inside the RTL
// equalizer, where the netlist keeps no such net. The trim_o port carries the
// same trim TrimDelay clocks later, so the input words are delayed by as much
// before they reach the check.
module rfl_gls_fir_check #(
    parameter int unsigned Lanes     = 8,
    parameter int unsigned Taps      = 12,
    parameter int unsigned TrimDelay = 5
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    valid_i,
    input logic [             Lanes-1:0][rfl_pkg::SampleWidth-1:0] data_i,
    input logic [rfl_pkg::TrimWidth-1:0]                           trim_o,
    input logic                                                    valid_o,
    input logic [             Lanes-1:0][     rfl_pkg::YWidth-1:0] y_o,
    input logic [  rfl_pkg::MaxTaps-1:0][   rfl_pkg::TapWidth-1:0] taps_o
);

  // ===========================================================================
  // Input delay
  // ===========================================================================

  logic [TrimDelay-1:0]                                      valid_q;
  logic [TrimDelay-1:0][Lanes-1:0][rfl_pkg::SampleWidth-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TrimDelay-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= {data_q[TrimDelay-2:0], data_i};
  end

  // ===========================================================================
  // Check
  // ===========================================================================

  rfl_tb_fir_check #(
      .Lanes(Lanes),
      .Taps (Taps)
  ) u_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[TrimDelay-1]),
      .data_i (data_q[TrimDelay-1]),
      .trim_i (trim_o),
      .valid_o(valid_o),
      .y_o    (y_o),
      .taps_o (taps_o)
  );

endmodule
