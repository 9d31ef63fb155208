// =============================================================================
// rfl_tim_norm.sv : normalization code of the timing loop
// =============================================================================

module rfl_tim_norm (
    input  logic              clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic              snr_en_i,
    input  logic              pat_en_i,
    input  logic signed [7:0] snr_code_i,
    input  logic signed [7:0] pat_code_i,
    input  logic              rise_i,
    input  logic        [3:0] kp_i,
    input  logic        [3:0] ki_i,
    output logic              frag_o,
    output logic        [1:0] frac_o,
    output logic        [3:0] kp_o,
    output logic        [3:0] ki_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int CodeMin = -32;
  localparam int CodeMax = 31;
  localparam int ShiftMax = 15;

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

  // Registered ahead of the detector's third stage, which keeps the add and
  // the limits out of that stage. A new pattern code then misses the first
  // two words of the next block, which is accepted because the codes change
  // only per block and per fragment.
  logic signed [8:0] code_sum;
  code_t             code;
  code_t             code_q;
  logic signed [3:0] shift;

  always_comb begin
    code_sum = (snr_en_i ? 9'(snr_code_i) : 9'sd0) + (pat_en_i ? 9'(pat_code_i) : 9'sd0);
    if (code_sum < 9'(CodeMin)) code = code_t'(CodeMin);
    else if (code_sum > 9'(CodeMax)) code = code_t'(CodeMax);
    else code = code_t'(code_sum);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= '0;
    end else begin
      code_q <= code;
    end
  end

  assign shift  = code_q[5:2];
  assign frac_o = code_q[1:0];

  // ===========================================================================
  // Shifts
  // ===========================================================================

  // Registered with the word sum, from the gains of the word in the last
  // detector stage
  always_ff @(posedge clk_i) begin
    kp_o <= fold(kp_i, shift);
    ki_o <= fold(ki_i, shift);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // With both factors off the loop sees the word sum and the geared shifts
  property p_neutral;
    @(posedge clk_i) disable iff (!rst_ni) !snr_en_i && !pat_en_i |=> code_q == '0;
  endproperty
  a_neutral :
  assert property (p_neutral);

  // A code of 0 passes the gains through
  property p_code_zero;
    @(posedge clk_i) disable iff (!rst_ni) code_q == '0 |=> kp_o == $past(
        kp_i
    ) && ki_o == $past(
        ki_i
    );
  endproperty
  a_code_zero :
  assert property (p_code_zero);
`endif

endmodule
