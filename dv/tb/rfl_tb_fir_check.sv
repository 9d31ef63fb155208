// =============================================================================
// rfl_tb_fir_check.sv : FIR output checked against the tap rule
// =============================================================================

module rfl_tb_fir_check #(
    parameter int unsigned Lanes = 8,
    parameter int unsigned Taps  = 12
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    valid_i,
    input logic [             Lanes-1:0][rfl_pkg::SampleWidth-1:0] data_i,
    input logic [rfl_pkg::TrimWidth-1:0]                           trim_i,
    input logic                                                    valid_o,
    input logic [             Lanes-1:0][     rfl_pkg::YWidth-1:0] y_o,
    input logic [  rfl_pkg::MaxTaps-1:0][   rfl_pkg::TapWidth-1:0] taps_o
);

  timeunit 1ps; timeprecision 1ps;

  import rfl_tb_pkg::*;

  localparam int HistWords = (Taps + Lanes - 2) / Lanes;

  // A word is only checked when the taps held still from this many clocks
  // before it entered until it left, because the clock at which the FIR
  // takes a new tap is internal
  localparam int TapGuard = 32;

  typedef struct {
    longint              clock;
    bit [Lanes-1:0][7:0] y;
  } fir_word_t;

  int                                                      samples     [$];
  int                                                      words_seen;
  longint                                                  clock;
  longint                                                  last_change;
  logic      [rfl_pkg::MaxTaps-1:0][rfl_pkg::TapWidth-1:0] taps_q;
  fir_word_t                                               expected    [$];

  // y[n] = sat8(floor((sum of w_i x[n-i] + 128 - c) / 256)), taps in signed 2.8 and the
  // equalizer's DC trim c of the word in Q8.8
  function automatic bit [7:0] fir_out(int n, longint trim);
    longint sum;
    longint value;
    sum = 128 - trim;
    for (int i = 0; i < int'(Taps); i++)
    sum += longint'($signed(taps_o[i])) * longint'(samples[n-i]);
    value = sum >>> 8;
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return 8'(value);
  endfunction

  initial begin
    clock       = 0;
    last_change = 0;
    words_seen  = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples.delete();
      expected.delete();
      words_seen  = 0;
      last_change = clock;
    end else begin
      fir_word_t word;
      clock++;
      if (taps_o[Taps-1:0] !== taps_q[Taps-1:0]) last_change = clock;
      taps_q = taps_o;

      // expected word from the input samples and the taps
      if (valid_i === 1'b1) begin
        for (int lane = 0; lane < int'(Lanes); lane++)
        samples.push_back(int'($signed(data_i[lane])));
        word.clock = clock;
        for (int lane = 0; lane < int'(Lanes); lane++)
        word.y[lane] = words_seen >= HistWords ?
            fir_out(samples.size() - int'(Lanes) + lane, longint'($signed(trim_i))) : 8'h0;
        if (words_seen < HistWords) word.clock = -1;
        while (samples.size() > int'(Lanes) * (HistWords + 1)) void'(samples.pop_front());
        words_seen++;
        expected.push_back(word);
      end

      // compare
      if (valid_o === 1'b1) begin
        if (expected.size() == 0) begin
          rfl_tb_log::error("FIR check: equalizer output word with no input word");
        end else begin
          word = expected.pop_front();
          if (word.clock >= 0 && last_change < word.clock - TapGuard) begin
            rfl_tb_fir_stats::checked++;
            for (int lane = 0; lane < int'(Lanes); lane++) begin
              if (y_o[lane] !== word.y[lane]) begin
                rfl_tb_fir_stats::mismatches++;
                rfl_tb_log::error($sformatf(
                                  "FIR check: lane %0d y %0d, expected %0d",
                                  lane,
                                  $signed(
                                      y_o[lane]
                                  ),
                                  $signed(
                                      word.y[lane]
                                  )
                                  ));
              end
            end
          end
        end
      end
    end
  end

endmodule

bind rfl_equalizer rfl_tb_fir_check #(
    .Lanes(Cfg.lanes),
    .Taps (Cfg.fir_taps)
) u_fir_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .data_i (data_i),
    .trim_i (trim_used),
    .valid_o(valid_o),
    .y_o    (y_o),
    .taps_o (taps_o)
);
