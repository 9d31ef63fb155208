// =============================================================================
// rfl_tim_norm.sv : normalization of the timing loop correction
// =============================================================================

module rfl_tim_norm #(
    parameter int unsigned ErrWidth = 21
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       snr_en_i,
    input  logic                       pat_en_i,
    input  logic signed [         7:0] snr_code_i,
    input  logic signed [         7:0] pat_code_i,
    input  logic                       rise_i,
    input  logic                       err_valid_i,
    input  logic signed [ErrWidth-1:0] err_i,
    input  logic        [         3:0] kp_i,
    input  logic        [         3:0] ki_i,
    output logic                       frag_o,
    output logic                       err_valid_o,
    output logic signed [  ErrWidth:0] err_o,
    output logic        [         3:0] kp_o,
    output logic        [         3:0] ki_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned ScaledWidth = ErrWidth + 1;
  localparam int CodeMin = -32;
  localparam int CodeMax = 31;
  localparam int ShiftMax = 15;

  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [5:0] code_t;

  function automatic logic [3:0] fold(logic [3:0] gain, logic signed [3:0] shift);
    logic signed [5:0] value;
    value = $signed({2'b00, gain}) - 6'(shift);
    if (value < 0) return '0;
    if (value > 6'(ShiftMax)) return 4'(ShiftMax);
    return 4'(value);
  endfunction

  // ===========================================================================
  // Fragment parity
  // ===========================================================================

  // Flips with the rise in step with the words, and selects the SNR code of
  // the fragment that the word at this stage belongs to
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frag_o <= 1'b0;
    end else if (rise_i) begin
      frag_o <= !frag_o;
    end
  end

  // ===========================================================================
  // Combined code
  // ===========================================================================

  logic signed [8:0] code_sum;
  code_t             code;
  logic signed [3:0] shift;
  logic        [1:0] frac;

  always_comb begin
    code_sum = (snr_en_i ? 9'(snr_code_i) : 9'sd0) + (pat_en_i ? 9'(pat_code_i) : 9'sd0);
    if (code_sum < 9'(CodeMin)) code = code_t'(CodeMin);
    else if (code_sum > 9'(CodeMax)) code = code_t'(CodeMax);
    else code = code_t'(code_sum);
  end

  assign shift = code[5:2];
  assign frac  = code[1:0];

  // ===========================================================================
  // Mantissa and shift
  // ===========================================================================

  scaled_t err_wide;
  scaled_t scaled;
  scaled_t err_q;
  logic    valid_q;
  logic [3:0] kp_q;
  logic [3:0] ki_q;

  assign err_wide = scaled_t'(err_i);

  always_comb begin
    unique case (frac)
      2'd0: scaled = err_wide;
      2'd1: scaled = err_wide + (err_wide >>> 2);
      2'd2: scaled = err_wide + (err_wide >>> 1);
      default: scaled = (err_wide <<< 1) - (err_wide >>> 2);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= err_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= scaled;
    kp_q  <= fold(kp_i, shift);
    ki_q  <= fold(ki_i, shift);
  end

  // ===========================================================================
  // Bypass
  // ===========================================================================

  // With both factors off the stage is left out, so the loop keeps its
  // latency of 16 clocks and its results bit for bit
  logic active;

  assign active      = snr_en_i || pat_en_i;
  assign err_valid_o = active ? valid_q : err_valid_i;
  assign err_o       = active ? err_q : err_wide;
  assign kp_o        = active ? kp_q : kp_i;
  assign ki_o        = active ? ki_q : ki_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The scaled sum keeps the sign of the word sum
  property p_scaled_range;
    @(posedge clk_i) disable iff (!rst_ni)
    err_valid_i |-> (scaled >= 0) == (err_wide >= 0) || scaled == '0 || err_wide == '0;
  endproperty
  a_scaled_range :
  assert property (p_scaled_range);
`endif

endmodule
