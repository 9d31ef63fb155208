// =============================================================================
// rfl_tim_loop.sv : PI loop filter and omega register
// =============================================================================

module rfl_tim_loop
  import rfl_pkg::*;
#(
    parameter int unsigned Lanes    = 8,
    parameter int unsigned ErrWidth = 21
) (
    input  logic                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         err_valid_i,
    input  logic signed [  ErrWidth-1:0] err_i,
    input  logic        [           3:0] kp_i,
    input  logic        [           3:0] ki_i,
    input  logic        [OmegaWidth-1:0] omega_nom_i,
    input  logic                         clear_i,
    input  logic                         preset_i,
    input  logic signed [          23:0] preset_freq_i,
    output logic        [OmegaWidth-1:0] omega_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // Proportional step in omega LSB (2^-24) is err * 2^(14 - log2(P) - Kp),
  // which moves the phase by err * 2^-(10 + Kp) samples over a word of P bits.
  // A word sum over P lanes then corrects the phase by the same amount per bit
  // at every P. The integrator keeps 8 bits below the omega LSB and steps by
  // err * 2^(14 - Ki), which is already the same per bit at every P. The sum
  // arrives with MantBits LSBs below the word sum, which both shifts drop.
  localparam int unsigned MantBits = 2;
  localparam int unsigned PropShift = 14 - $clog2(Lanes) - MantBits;
  localparam int unsigned IntShift = 14 - MantBits;
  localparam int unsigned IntFrac = 8;
  localparam int unsigned WideWidth = 48;
  localparam longint PropLimit = 64'sd1 <<< 17;
  localparam longint IntLimit = 64'sd1 <<< (18 + IntFrac);
  localparam longint OmegaMin = 64'sd1 <<< 22;
  localparam longint OmegaMax = (64'sd1 <<< OmegaWidth) - 1;
  localparam int unsigned IntWidth = 18 + IntFrac + 2;

  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic signed [IntWidth-1:0] integ_t;

  function automatic longint clamp(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // ===========================================================================
  // Gains
  // ===========================================================================

  wide_t prop;
  wide_t step;

  assign prop = err_valid_i ? (wide_t'(err_i) <<< PropShift) >>> kp_i : wide_t'(0);
  assign step = err_valid_i ? (wide_t'(err_i) <<< IntShift) >>> ki_i : wide_t'(0);

  // ===========================================================================
  // Integrator and omega
  // ===========================================================================

  integ_t freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q  <= '0;
      omega_o <= OmegaWidth'(1) << (OmegaWidth - 2);
    end else if (preset_i) begin
      freq_q <= integ_t'(clamp(longint'(preset_freq_i) <<< IntFrac, -IntLimit, IntLimit));
      omega_o <= OmegaWidth'(clamp(
          longint'(omega_nom_i) + longint'(preset_freq_i), OmegaMin, OmegaMax
      ));
    end else if (clear_i) begin
      freq_q  <= '0;
      omega_o <= omega_nom_i;
    end else begin
      freq_q <= integ_t'(clamp(longint'(freq_q) + longint'(step), -IntLimit, IntLimit));
      omega_o <= OmegaWidth'(clamp(
          longint'(omega_nom_i) + (longint'(freq_q) >>> IntFrac) + clamp(
              longint'(prop), -PropLimit, PropLimit
          ),
          OmegaMin,
          OmegaMax
      ));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_preset_clear;
    @(posedge clk_i) disable iff (!rst_ni) !(preset_i && clear_i);
  endproperty
  a_preset_clear :
  assert property (p_preset_clear);

  property p_freq_range;
    @(posedge clk_i) disable iff (!rst_ni)
    longint'(freq_q) <= IntLimit && longint'(freq_q) >= -IntLimit;
  endproperty
  a_freq_range :
  assert property (p_freq_range);
`endif

endmodule
