// =============================================================================
// rfl_eq_fir_lane.sv : one output lane of the equalizer FIR
// =============================================================================

module rfl_eq_fir_lane
  import rfl_pkg::*;
#(
    parameter int unsigned Taps = 12
) (
    input  logic                                  clk_i,
    input  logic [     Taps-1:0][SampleWidth-1:0] samples_i,
    input  logic [     Taps-1:0][   TapWidth-1:0] taps_i,
    input  logic [TrimWidth-1:0]                  trim_i,
    output logic [   YWidth-1:0]                  y_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned TapPoint     = 8;
  localparam int unsigned ProdWidth    = TapWidth + SampleWidth;
  localparam int unsigned QuadWidth    = ProdWidth + 2;
  localparam int unsigned SumWidth     = ProdWidth + 4;
  localparam int unsigned RoundedWidth = SumWidth - TapPoint;

  localparam logic signed [RoundedWidth-1:0] YMax       = RoundedWidth'(127);
  localparam logic signed [RoundedWidth-1:0] YMin       = -RoundedWidth'(128);
  localparam logic signed [ProdWidth-1:0]    RoundConst = ProdWidth'(1) <<< (TapPoint - 1);
  // verilog_format: on

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [QuadWidth-1:0] quad_t;
  typedef logic signed [YWidth-1:0] y_t;

  function automatic y_t sat_y(logic signed [SumWidth-1:0] sum);
    logic signed [RoundedWidth-1:0] rounded;
    rounded = RoundedWidth'(sum >>> TapPoint);
    if (rounded > YMax) begin
      return YWidth'(YMax);
    end else if (rounded < YMin) begin
      return YWidth'(YMin);
    end
    return YWidth'(rounded);
  endfunction

  // ===========================================================================
  // Stage 1: products
  // ===========================================================================

  prod_t [Taps-1:0] prod_q;

  // The rounding constant and the DC trim ride on the product of tap 0 as one more partial
  // product row, so the trim costs no adder level in the tree.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Taps; i++) begin
      if (i == 0) begin
        prod_q[i] <= ProdWidth'($signed(taps_i[i])) * ProdWidth'($signed(samples_i[i])) +
            RoundConst - ProdWidth'($signed(trim_i));
      end else begin
        prod_q[i] <= ProdWidth'($signed(taps_i[i])) * ProdWidth'($signed(samples_i[i]));
      end
    end
  end

  // ===========================================================================
  // Stage 2: adder tree, first two levels
  // ===========================================================================

  prod_t [MaxTaps-1:0] prod_pad;
  quad_t [3:0] quad_q;

  for (genvar i = 0; i < MaxTaps; i++) begin : g_pad
    if (i < Taps) begin : g_used
      assign prod_pad[i] = prod_q[i];
    end else begin : g_zero
      assign prod_pad[i] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 4; k++) begin
      quad_q[k] <= (QuadWidth'(prod_pad[4*k]) + QuadWidth'(prod_pad[4*k+1]))
                 + (QuadWidth'(prod_pad[4*k+2]) + QuadWidth'(prod_pad[4*k+3]));
    end
  end

  // ===========================================================================
  // Stage 3: adder tree, last two levels, round and saturate
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    y_o <= $unsigned(
        sat_y(
            (SumWidth'(quad_q[0]) + SumWidth'(quad_q[1]))
                           + (SumWidth'(quad_q[2]) + SumWidth'(quad_q[3]))
        )
    );
  end

endmodule
