// =============================================================================
// rfl_tb_timing_probe.sv : sampling positions of the timing unit
// =============================================================================

module rfl_tb_timing_probe
  import rfl_pkg::*;
  import rfl_tb_pkg::*;
#(
    parameter int unsigned Lanes = 8,
    localparam int unsigned BaseWidth = $clog2(Lanes + 1),
    localparam int unsigned MuWidth = 8
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               word_valid,
    input rfl_side_t                          word_side,
    input logic      [Lanes:0]                inst_valid,
    input logic      [Lanes:0][BaseWidth-1:0] inst_base,
    input logic      [Lanes:0][  MuWidth-1:0] inst_mu
);

  // ===========================================================================
  // Word of the instants
  // ===========================================================================

  // The NCO outputs of a cycle belong to the word that entered the cycle before
  logic word_valid_q;
  logic word_rise_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_rise_q  <= 1'b0;
    end else begin
      word_valid_q <= word_valid;
      word_rise_q  <= word_valid && word_side.rise;
    end
  end

  // ===========================================================================
  // Instant stream
  // ===========================================================================

  // Word count since the last rise word, stream index since reset, and the
  // instants of a rise word that still fill the previous output word
  longint words;
  longint stream;
  int     skip;
  bit     active;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words  <= 0;
      stream <= 0;
      skip   <= 0;
      active <= 1'b0;
    end else if (word_valid_q) begin
      longint base_word;
      longint next;
      int     to_skip;
      next    = stream;
      to_skip = skip;
      if (word_rise_q) begin
        base_word = 0;
        to_skip   = int'((Lanes - next % Lanes) % Lanes);
        rfl_tb_timing_log::start_fragment();
        active <= 1'b1;
      end else begin
        base_word = words;
      end
      for (int k = 0; k <= int'(Lanes); k++) begin
        if (inst_valid[k]) begin
          if (to_skip > 0) begin
            to_skip--;
          end else if (active || word_rise_q) begin
            rfl_tb_timing_log::add(
                real'(base_word * Lanes) + real'(inst_base[k]) - 1.0 + real'(inst_mu[k]) / 256.0);
          end
          next++;
        end
      end
      words  <= base_word + 1;
      stream <= next;
      skip   <= to_skip;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Valid instants form a prefix of inst_valid
  for (genvar k = 1; k <= Lanes; k++) begin : g_prefix
    a_inst_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inst_valid[k] |-> inst_valid[k-1])
    else $error("timing probe: instant %0d valid without instant %0d", k, k - 1);
  end

  a_inst_follow_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |inst_valid |-> word_valid_q)
  else $error("timing probe: instants without a word in the cycle before");

endmodule
