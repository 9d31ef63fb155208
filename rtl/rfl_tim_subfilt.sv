// =============================================================================
// rfl_tim_subfilt.sv : Farrow sub-filters per base sample
// =============================================================================

module rfl_tim_subfilt
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                            clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                            valid_i,
    input  logic      [Cfg.lanes-1:0][SampleWidth-1:0]      data_i,
    input  rfl_side_t                                       side_i,
    output logic                                            word_valid_o,
    output rfl_side_t                                       word_side_o,
    output logic      [  Cfg.lanes:0][            3:0][9:0] coef_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned CoefWidth = 10;

  // round(n / 3) = floor((n + 1) / 3), taken as floor(u * 683 / 2048) - 128
  // on u = n + 385, which is exact for 0 <= u < 1024
  localparam int unsigned ThirdBias = 385;
  localparam int unsigned ThirdMul = 683;
  localparam int unsigned ThirdShift = 11;
  localparam int unsigned ThirdOff = 128;

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [CoefWidth-1:0] coef_t;

  // ===========================================================================
  // Sample window
  // ===========================================================================

  // Bases 0..P-1 of word V-1 need the last sample of word V-2 and the first
  // two samples of word V, so the word is processed one cycle after arrival.
  logic      [Lanes-1:0][SampleWidth-1:0] cur_q;
  logic                                   cur_valid_q;
  rfl_side_t                              cur_side_q;
  sample_t                                tail_q;
  sample_t   [Lanes+2:0]                  window;

  always_ff @(posedge clk_i) begin
    cur_q  <= data_i;
    tail_q <= sample_t'(cur_q[Lanes-1]);
  end

  always_comb begin
    window[0] = tail_q;
    for (int i = 0; i < Lanes; i++) begin
      window[i+1] = sample_t'(cur_q[i]);
    end
    window[Lanes+1] = sample_t'(data_i[0]);
    window[Lanes+2] = sample_t'(data_i[1]);
  end

  // ===========================================================================
  // Stage 1: sums
  // ===========================================================================

  logic  [Lanes-1:0][CoefWidth-1:0] s1_diff_u;
  logic  [Lanes-1:0][CoefWidth-1:0] s1_wsum_u;
  coef_t [Lanes-1:0]                s1_ab;
  coef_t [Lanes-1:0]                s1_tba;
  coef_t [Lanes-1:0]                s1_c2;
  coef_t [Lanes-1:0]                s1_c0;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Lanes; b++) begin
      s1_diff_u[b] <= CoefWidth'(int'(window[b+3]) - int'(window[b]) + int'(ThirdBias));
      s1_wsum_u[b] <= CoefWidth'(2 * int'(window[b]) + int'(window[b+3]) + int'(ThirdBias));
      s1_ab[b]     <= coef_t'(int'(window[b+1]) - int'(window[b+2]));
      s1_tba[b]    <= coef_t'(2 * int'(window[b+2]) - int'(window[b+1]));
      s1_c2[b]     <= coef_t'(int'(window[b]) + int'(window[b+2]) - 2 * int'(window[b+1]));
      s1_c0[b]     <= coef_t'(window[b+1]);
    end
  end

  // ===========================================================================
  // Stage 2: thirds
  // ===========================================================================

  coef_t [Lanes-1:0] s2_r3;
  coef_t [Lanes-1:0] s2_r1;
  coef_t [Lanes-1:0] s2_ab;
  coef_t [Lanes-1:0] s2_tba;
  coef_t [Lanes-1:0] s2_c2;
  coef_t [Lanes-1:0] s2_c0;

  function automatic coef_t round_third(logic [CoefWidth-1:0] biased);
    logic [CoefWidth+ThirdShift-1:0] product;
    product = (CoefWidth + ThirdShift)'(biased) * (CoefWidth + ThirdShift)'(ThirdMul);
    return coef_t'(product >> ThirdShift) - coef_t'(ThirdOff);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Lanes; b++) begin
      s2_r3[b]  <= round_third(s1_diff_u[b]);
      s2_r1[b]  <= round_third(s1_wsum_u[b]);
      s2_ab[b]  <= s1_ab[b];
      s2_tba[b] <= s1_tba[b];
      s2_c2[b]  <= s1_c2[b];
      s2_c0[b]  <= s1_c0[b];
    end
  end

  // ===========================================================================
  // Stage 3: coefficients
  // ===========================================================================

  // Base -1 of a word is base P-1 of the word before it
  always_ff @(posedge clk_i) begin
    coef_o[0] <= coef_o[Lanes];
    for (int b = 0; b < Lanes; b++) begin
      coef_o[b+1][3] <= s2_ab[b] + s2_r3[b];
      coef_o[b+1][2] <= s2_c2[b];
      coef_o[b+1][1] <= s2_tba[b] - s2_r1[b];
      coef_o[b+1][0] <= s2_c0[b];
    end
  end

  // ===========================================================================
  // Word control
  // ===========================================================================

  logic      [1:0] valid_pipe_q;
  rfl_side_t [1:0] side_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      cur_side_q   <= '0;
      valid_pipe_q <= '0;
      side_pipe_q  <= '0;
    end else begin
      cur_valid_q  <= valid_i;
      cur_side_q   <= side_i;
      valid_pipe_q <= {valid_pipe_q[0], cur_valid_q};
      side_pipe_q  <= {side_pipe_q[0], cur_side_q};
    end
  end

  assign word_valid_o = valid_pipe_q[1];
  assign word_side_o  = side_pipe_q[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Lanes >= 4 && Lanes % 4 == 0)
    else $error("rfl_tim_subfilt: lanes must be a multiple of 4");
  end

  // C1 and C3 stay within +-510 half-LSB, so they never wrap
  function automatic logic coef_ok(coef_t value);
    return int'(value) >= -510 && int'(value) <= 510;
  endfunction

  property p_coef_range;
    @(posedge clk_i) disable iff (!rst_ni) valid_pipe_q[1] |=> coef_ok(
        coef_o[Lanes][3]
    ) && coef_ok(
        coef_o[Lanes][1]
    );
  endproperty
  a_coef_range :
  assert property (p_coef_range);
`endif

endmodule
