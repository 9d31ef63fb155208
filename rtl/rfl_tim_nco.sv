// =============================================================================
// rfl_tim_nco.sv : interpolation instant generator
// =============================================================================

module rfl_tim_nco
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                  valid_i,
    input  logic        [OmegaWidth-1:0]                          omega_i,
    input  logic                                                  jump_valid_i,
    input  logic signed [OmegaWidth-2:0]                          jump_i,
    output logic        [   Cfg.lanes:0]                          inst_valid_o,
    output logic        [   Cfg.lanes:0][$clog2(Cfg.lanes+1)-1:0] inst_base_o,
    output logic        [   Cfg.lanes:0][                    7:0] inst_mu_o,
    output logic                                                  jumped_o,
    output logic        [OmegaWidth-1:0]                          phase_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Outs = Lanes + 1;
  localparam int unsigned Cands = Lanes + 2;
  localparam int unsigned FracWidth = OmegaWidth - 2;
  localparam int unsigned MuWidth = 8;
  localparam int unsigned BaseWidth = $clog2(Lanes + 1);
  localparam int unsigned PosInt = $clog2(4 * Cands) + 1;
  localparam int unsigned PosWidth = PosInt + FracWidth;

  typedef logic signed [PosWidth-1:0] pos_t;

  // ===========================================================================
  // Candidate steps
  // ===========================================================================

  // step_q[k] = k * omega - P, plus the phase jump in the one cycle it applies
  pos_t [     Cands-1:0] step_q;
  logic                  step_jump_q;
  // verilator lint_off UNUSEDSIGNAL
  // Read by testbench probes only
  logic [OmegaWidth-1:0] nco_omega_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Cands; k++) begin
        step_q[k] <= pos_t'((longint'(k) - longint'(Lanes)) <<< FracWidth);
      end
      step_jump_q <= 1'b0;
      nco_omega_q <= OmegaWidth'(1) << FracWidth;
    end else begin
      for (int k = 0; k < Cands; k++) begin
        step_q[k] <= pos_t'(longint'(k) * longint'(omega_i) - (longint'(Lanes) <<< FracWidth)
                            + (jump_valid_i ? longint'(jump_i) : 64'sd0));
      end
      step_jump_q <= jump_valid_i;
      nco_omega_q <= omega_i;
    end
  end

  // ===========================================================================
  // Recursion
  // ===========================================================================

  // nco_phase_q is the position of the next instant, in samples from lane 0
  // of the word at the NCO. inst_pos gives every candidate instant of the
  // word; the first inst_count of them are interpolated.
  logic [     OmegaWidth-1:0] nco_phase_q;
  pos_t [          Cands-1:0] cand;
  // verilator lint_off UNUSEDSIGNAL
  // Read by testbench probes only
  pos_t [          Cands-1:0] inst_pos;
  // verilator lint_on UNUSEDSIGNAL
  logic [          Cands-1:0] in_word;
  logic [          Cands-1:0] take;
  logic [          Cands-1:0] take_prev;
  logic                       running;
  // verilator lint_off UNUSEDSIGNAL
  // Read by testbench probes only
  logic [$clog2(Cands+1)-1:0] inst_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [     OmegaWidth-1:0] phase_next;

  always_comb begin
    for (int k = 0; k < Cands; k++) begin
      cand[k]     = pos_t'(nco_phase_q) + step_q[k];
      inst_pos[k] = cand[k] + pos_t'(longint'(Lanes) <<< FracWidth);
      in_word[k]  = cand[k][PosWidth-1];
    end

    // First candidate past the word sets the next phase
    running = 1'b1;
    for (int k = 0; k < Cands; k++) begin
      running = running && in_word[k];
      take[k] = running;
    end

    inst_count = '0;
    phase_next = '0;
    for (int k = 0; k < Cands; k++) begin
      if (take[k]) begin
        inst_count = ($clog2(Cands + 1))'(k + 1);
      end
    end
    take_prev = {take[Cands-2:0], 1'b1};
    for (int k = 0; k < Cands; k++) begin
      if (!in_word[k] && take_prev[k]) begin
        phase_next = OmegaWidth'(cand[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_phase_q <= '0;
    end else if (valid_i) begin
      nco_phase_q <= phase_next;
    end
  end

  // ===========================================================================
  // Instants out
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_valid_o <= '0;
      jumped_o     <= 1'b0;
    end else begin
      for (int k = 0; k < Outs; k++) begin
        inst_valid_o[k] <= valid_i && take[k];
      end
      jumped_o <= valid_i && step_jump_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Outs; k++) begin
      inst_base_o[k] <= BaseWidth'((cand[k] >>> FracWidth) + pos_t'(Lanes + 1));
      inst_mu_o[k]   <= cand[k][FracWidth-1-:MuWidth];
    end
  end

  assign phase_o = nco_phase_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Instants never reach back past base -1
  property p_base_range;
    @(posedge clk_i) disable iff (!rst_ni)
    valid_i && take[0] |-> (cand[0] >>> FracWidth) >= -pos_t'(Lanes + 1);
  endproperty
  a_base_range :
  assert property (p_base_range);

  // At most P + 1 instants per word
  property p_count;
    @(posedge clk_i) disable iff (!rst_ni) valid_i |-> !take[Cands-1];
  endproperty
  a_count :
  assert property (p_count);

  // The jump is applied to a valid word
  property p_jump_word;
    @(posedge clk_i) disable iff (!rst_ni) step_jump_q |-> valid_i;
  endproperty
  a_jump_word :
  assert property (p_jump_word);
`endif

endmodule
