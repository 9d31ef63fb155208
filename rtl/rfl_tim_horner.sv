// =============================================================================
// rfl_tim_horner.sv : Farrow lane select and Horner evaluation
// =============================================================================

module rfl_tim_horner
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [Cfg.lanes:0]                               inst_valid_i,
    input  logic [Cfg.lanes:0][$clog2(Cfg.lanes+1)-1:0]      inst_base_i,
    input  logic [Cfg.lanes:0][                    7:0]      inst_mu_i,
    input  logic [Cfg.lanes:0][                    3:0][9:0] coef_i,
    output logic [Cfg.lanes:0]                               interp_valid_o,
    output logic [Cfg.lanes:0][        SampleWidth-1:0]      interp_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Outs = Lanes + 1;
  localparam int unsigned CoefWidth = 10;
  localparam int unsigned MuWidth = 8;
  localparam int CoefMax = 2 ** (CoefWidth - 1) - 1;
  localparam int SampleMax = 2 ** (SampleWidth - 1) - 1;

  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic [MuWidth-1:0] mu_t;

  function automatic int saturate(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit - 1) return -limit - 1;
    return value;
  endfunction

  // v * mu / 256 + c, rounded half up to the unit of c
  function automatic coef_t horner_step(coef_t v, mu_t mu, coef_t c);
    int sum;
    sum = int'(v) * int'({1'b0, mu}) + (int'(c) <<< MuWidth) + (1 <<< (MuWidth - 1));
    return coef_t'(saturate(sum >>> MuWidth, CoefMax));
  endfunction

  // ===========================================================================
  // Lane select
  // ===========================================================================

  coef_t [Outs-1:0][3:0] sel_coef_q;
  mu_t   [Outs-1:0]      sel_mu_q;
  logic  [Outs-1:0]      sel_valid_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Outs; k++) begin
      sel_coef_q[k] <= coef_i[inst_base_i[k]];
      sel_mu_q[k]   <= inst_mu_i[k];
    end
  end

  // ===========================================================================
  // Horner stages
  // ===========================================================================

  coef_t [Outs-1:0]      h1_v;
  coef_t [Outs-1:0][1:0] h1_coef;
  mu_t   [Outs-1:0]      h1_mu;
  logic  [Outs-1:0]      h1_valid;
  coef_t [Outs-1:0]      h2_v;
  coef_t [Outs-1:0]      h2_c0;
  mu_t   [Outs-1:0]      h2_mu;
  logic  [Outs-1:0]      h2_valid;

  // Stage 1: c3 * mu + c2
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Outs; k++) begin
      h1_v[k]    <= horner_step(sel_coef_q[k][3], sel_mu_q[k], sel_coef_q[k][2]);
      h1_coef[k] <= {sel_coef_q[k][1], sel_coef_q[k][0]};
      h1_mu[k]   <= sel_mu_q[k];
    end
  end

  // Stage 2: (...) * mu + c1
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Outs; k++) begin
      h2_v[k]  <= horner_step(h1_v[k], h1_mu[k], h1_coef[k][1]);
      h2_c0[k] <= h1_coef[k][0];
      h2_mu[k] <= h1_mu[k];
    end
  end

  // Stage 3: (...) * mu + c0, back from half-LSB to LSB
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Outs; k++) begin
      interp_o[k] <= SampleWidth'(saturate(
          (int'(h2_v[k]) * int'({1'b0, h2_mu[k]}) + (int'(h2_c0[k]) <<< (MuWidth + 1))
           + (1 <<< MuWidth)) >>> (MuWidth + 1),
          SampleMax
      ));
    end
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q    <= '0;
      h1_valid       <= '0;
      h2_valid       <= '0;
      interp_valid_o <= '0;
    end else begin
      sel_valid_q    <= inst_valid_i;
      h1_valid       <= sel_valid_q;
      h2_valid       <= h1_valid;
      interp_valid_o <= h2_valid;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Valid lanes form a prefix
  property p_prefix;
    @(posedge clk_i) disable iff (!rst_ni) ((interp_valid_o + 1'b1) & interp_valid_o) == '0;
  endproperty
  a_prefix :
  assert property (p_prefix);

  property p_base_range;
    @(posedge clk_i) disable iff (!rst_ni) inst_valid_i[0] |-> int'(inst_base_i[0]) <= Lanes;
  endproperty
  a_base_range :
  assert property (p_base_range);
`endif

endmodule
