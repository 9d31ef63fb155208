// =============================================================================
// rfl_tim_snr.sv : preamble SNR measurement and gain code
// =============================================================================

module rfl_tim_snr
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                           clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                           valid_i,
    input  logic        [  Cfg.lanes-1:0][SampleWidth-1:0] data_i,
    input  logic                                           rise_i,
    input  logic                                           dft_valid_i,
    input  logic                                           dft_start_i,
    input  logic signed [SampleWidth+3:0]                  dft_i_i,
    input  logic signed [SampleWidth+3:0]                  dft_q_i,
    input  logic                                           fire_i,
    input  logic        [  SnrLevels-1:0][            7:0] thresh_i,
    input  logic        [  SnrLevels-1:0][            7:0] gain_i,
    input  logic                                           read_frag_i,
    output logic signed [            7:0]                  code_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LogLanes = $clog2(Lanes);
  localparam int unsigned Quads = Lanes / 4;
  localparam int unsigned SquareWidth = 2 * SampleWidth;
  localparam int unsigned QuadWidth = SquareWidth + 2;
  localparam int unsigned WordWidth = SquareWidth + LogLanes;
  localparam int unsigned EnergyWidth = 24;
  localparam int unsigned TotalWidth = 17;
  localparam int unsigned WordsWidth = 8;
  localparam int unsigned LowWidth = 9;
  localparam int unsigned ChunkWidth = 10;
  localparam int unsigned MagWidth = TotalWidth - 1;
  localparam int unsigned WideWidth = 36;
  localparam int unsigned LogWidth = 11;
  localparam int unsigned SnrMax = 255;
  localparam int unsigned CodeWidth = 8;

  // The code stage settles this many cycles after the last window word has
  // entered the energy sum, well ahead of the jump
  localparam int unsigned SettleCycles = 10;

  typedef logic [SquareWidth-1:0] square_t;
  typedef logic signed [TotalWidth-1:0] total_t;
  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic signed [LogWidth-1:0] log_t;
  typedef logic signed [CodeWidth-1:0] code_t;

  // ===========================================================================
  // Sample energy
  // ===========================================================================

  square_t [      Lanes-1:0]                square_q;
  logic    [      Quads-1:0][QuadWidth-1:0] quad_q;
  logic    [  WordWidth-1:0]                word_energy_q;
  logic    [EnergyWidth-1:0]                energy_q;
  logic    [            1:0]                win_valid_q;
  logic    [            1:0]                win_start_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Lanes; k++) begin
      square_q[k] <= square_t'($signed(data_i[k]) * $signed(data_i[k]));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < Quads; q++) begin
      quad_q[q] <= QuadWidth'(square_q[4*q]) + QuadWidth'(square_q[4*q+1])
                 + QuadWidth'(square_q[4*q+2]) + QuadWidth'(square_q[4*q+3]);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [WordWidth-1:0] sum;
    sum = '0;
    for (int q = 0; q < Quads; q++) begin
      sum = sum + WordWidth'(quad_q[q]);
    end
    word_energy_q <= sum;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= '0;
      win_start_q <= '0;
    end else begin
      win_valid_q <= {win_valid_q[0], dft_valid_i};
      win_start_q <= {win_start_q[0], dft_valid_i && dft_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_q[1]) begin
      energy_q <= (win_start_q[1] ? '0 : energy_q) + EnergyWidth'(word_energy_q);
    end
  end

  // ===========================================================================
  // Coherent DFT total and window size
  // ===========================================================================

  total_t                  total_i_q;
  total_t                  total_q_q;
  logic   [WordsWidth-1:0] words_q;

  always_ff @(posedge clk_i) begin
    if (dft_valid_i) begin
      total_i_q <= (dft_start_i ? '0 : total_i_q) + TotalWidth'(dft_i_i);
      total_q_q <= (dft_start_i ? '0 : total_q_q) + TotalWidth'(dft_q_i);
      words_q   <= (dft_start_i ? '0 : words_q) + 1'b1;
    end
  end

  // ===========================================================================
  // Tone and noise powers
  // ===========================================================================

  // One set of three 10 by 10 multipliers serves |I|, |Q| and N E in turn,
  // chosen by a free-running turn counter. |I| and |Q| are split at bit 9
  // and E in 10-bit chunks, so a product is (p0 << s + p1) << 10 + p2 with
  // s = 8 for a square and 10 for N E. The sums are stable a few clocks after
  // the window, and the result is taken at the fire.
  typedef enum logic [1:0] {
    TurnI,
    TurnQ,
    TurnEnergy
  } turn_e;

  typedef logic [ChunkWidth-1:0] operand_t;
  typedef logic [2*ChunkWidth-1:0] product_t;

  turn_e                       turn_q;
  turn_e                       product_turn_q;
  turn_e                       upper_turn_q;
  logic     [    MagWidth-1:0] magnitude_i_q;
  logic     [    MagWidth-1:0] magnitude_q_q;
  logic     [3*ChunkWidth-1:0] energy_wide;
  logic     [    MagWidth-1:0] magnitude;
  operand_t [             2:0] operand_a;
  operand_t [             2:0] operand_b;
  product_t [             2:0] product_q;
  wide_t                       upper_q;
  product_t                    low_q;
  wide_t                       square_i_q;
  wide_t                       square_q_q;
  wide_t                       total_ne_q;
  wide_t                       ne_q;
  wide_t                       tone_q;
  wide_t                       tone_hold_q;
  wide_t                       noise_q;

  assign energy_wide = (3 * ChunkWidth)'(energy_q);
  assign magnitude   = turn_q == TurnQ ? magnitude_q_q : magnitude_i_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q         <= TurnI;
      product_turn_q <= TurnI;
      upper_turn_q   <= TurnI;
    end else begin
      turn_q         <= turn_q == TurnEnergy ? TurnI : turn_e'(turn_q + 1'b1);
      product_turn_q <= turn_q;
      upper_turn_q   <= product_turn_q;
    end
  end

  always_comb begin
    if (turn_q == TurnEnergy) begin
      for (int c = 0; c < 3; c++) begin
        operand_a[c] = energy_wide[(2-c)*ChunkWidth+:ChunkWidth];
        operand_b[c] = operand_t'(words_q);
      end
    end else begin
      operand_a[0] = operand_t'(magnitude[MagWidth-1:LowWidth]);
      operand_b[0] = operand_t'(magnitude[MagWidth-1:LowWidth]);
      operand_a[1] = operand_t'(magnitude[MagWidth-1:LowWidth]);
      operand_b[1] = operand_t'(magnitude[LowWidth-1:0]);
      operand_a[2] = operand_t'(magnitude[LowWidth-1:0]);
      operand_b[2] = operand_t'(magnitude[LowWidth-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    magnitude_i_q <= MagWidth'(total_i_q < 0 ? -total_i_q : total_i_q);
    magnitude_q_q <= MagWidth'(total_q_q < 0 ? -total_q_q : total_q_q);

    for (int c = 0; c < 3; c++) begin
      product_q[c] <= operand_a[c] * operand_b[c];
    end

    upper_q <= (wide_t'(product_q[0]) <<< (product_turn_q == TurnEnergy ? ChunkWidth : 8))
             + wide_t'(product_q[1]);
    low_q <= product_q[2];

    unique case (upper_turn_q)
      TurnI:   square_i_q <= (upper_q <<< ChunkWidth) + wide_t'(low_q);
      TurnQ:   square_q_q <= (upper_q <<< ChunkWidth) + wide_t'(low_q);
      default: total_ne_q <= (upper_q <<< ChunkWidth) + wide_t'(low_q);
    endcase

    // tone = 2 (I^2 + Q^2), noise = N E - tone
    tone_q      <= (square_i_q + square_q_q) <<< 1;
    ne_q        <= total_ne_q <<< LogLanes;
    tone_hold_q <= tone_q;
    noise_q     <= ne_q - tone_q;
  end

  // ===========================================================================
  // SNR and gain code
  // ===========================================================================

  log_t        tone_log_q;
  log_t        noise_log_q;
  logic        noise_pos_q;
  logic  [7:0] snr_q;
  code_t       code_q;
  log_t        difference;

  assign difference = tone_log_q - noise_log_q;

  always_ff @(posedge clk_i) begin
    tone_log_q  <= rfl_log_code(tone_hold_q);
    noise_log_q <= rfl_log_code(noise_q);
    noise_pos_q <= noise_q > 0;

    if (!noise_pos_q || difference > log_t'(SnrMax)) begin
      snr_q <= 8'(SnrMax);
    end else if (difference < 0) begin
      snr_q <= '0;
    end else begin
      snr_q <= 8'(difference);
    end

    // highest threshold reached
    code_q <= '0;
    for (int i = 0; i < SnrLevels; i++) begin
      if (snr_q >= thresh_i[i]) code_q <= $signed(gain_i[i]);
    end
  end

  // ===========================================================================
  // Code per fragment
  // ===========================================================================

  // Two slots, one per fragment parity, so that a fragment's code can be
  // written while the words of the fragment before are still in the loop
  logic        frag_q;
  code_t [1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frag_q <= 1'b0;
      slot_q <= '0;
    end else begin
      if (valid_i && rise_i) begin
        frag_q          <= !frag_q;
        slot_q[!frag_q] <= '0;
      end
      if (fire_i) begin
        slot_q[frag_q] <= code_q;
      end
    end
  end

  assign code_o = slot_q[read_frag_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [4:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (dft_valid_i || win_valid_q != '0) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  initial begin
    assert (Lanes % 4 == 0)
    else $error("rfl_tim_snr: lanes must be a multiple of four");
  end

  // The code is taken only after the pipeline has settled
  property p_settled;
    @(posedge clk_i) disable iff (!rst_ni) fire_i |-> quiet_q >= 5'(SettleCycles);
  endproperty
  a_settled :
  assert property (p_settled);

  property p_fire_rise;
    @(posedge clk_i) disable iff (!rst_ni) fire_i |-> !(valid_i && rise_i);
  endproperty
  a_fire_rise :
  assert property (p_fire_rise);
`endif

endmodule
