// =============================================================================
// tb_sova.sv : detector smoke test on a PR target stream
// =============================================================================

`ifndef SOVA_LANES
`define SOVA_LANES 8
`endif
`ifndef SOVA_DEPTH
`define SOVA_DEPTH 32
`endif

module tb_sova;

  import rfl_pkg::*;

  localparam rfl_cfg_t Cfg = rfl_cfg_make(`SOVA_LANES, 12, `SOVA_DEPTH);
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Window = rfl_sova_window(Cfg);
  localparam int unsigned Engines = rfl_sova_engines(Cfg);
  localparam int unsigned LatencyLimit = Window + Cfg.sova_block / Lanes + 16;

  // Words per phase: noiseless, lightly noisy, noisy with input bubbles
  localparam int unsigned CleanWords = 1200;
  localparam int unsigned NoisyWords = 1200;
  localparam int unsigned BubbleWords = 800;
  localparam int unsigned CheckedWords = CleanWords + NoisyWords + BubbleWords;
  localparam real NoiseSigma = 2.0;
  localparam int unsigned BubblePercent = 5;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                   clk;
  logic                                   rst_n;
  logic                                   valid_in;
  logic         [Lanes-1:0][  YWidth-1:0] y_in;
  rfl_side_t                              side_in;
  rfl_run_cfg_t                           run_cfg;
  logic                                   valid_out;
  logic         [Lanes-1:0][LlrWidth-1:0] llr_out;
  rfl_side_t                              side_out;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  rfl_sova #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .y_i    (y_in),
      .side_i (side_in),
      .cfg_i  (run_cfg),
      .valid_o(valid_out),
      .llr_o  (llr_out),
      .side_o (side_out)
  );

  // ===========================================================================
  // Channel model: random bits through the reset target
  // ===========================================================================

  int                    errors;
  int                    sent;
  int                    received;
  int                    first_out_cycle;
  int                    cycle;
  logic                  continuous;
  logic      [Lanes-1:0] bits_sent          [$];
  rfl_side_t             sides_sent         [$];
  int                    cycles_sent        [$];
  int                    first_bubble_cycle;
  int                    previous_a1;
  int                    previous_a2;

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1, 1 << 30))) / real'(1 << 30);
    u2 = (real'($urandom_range(0, 1 << 30))) / real'(1 << 30);
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  task automatic make_word(input real sigma, output logic [Lanes-1:0][YWidth-1:0] y,
                           output logic [Lanes-1:0] bits);
    for (int l = 0; l < Lanes; l++) begin
      int  a;
      real level;
      int  sample;
      bits[l] = 1'($urandom_range(0, 1));
      a = bits[l] ? 1 : -1;
      level = real'(int'(run_cfg.g0) * a + int'(run_cfg.g1) * previous_a1 +
                    int'(run_cfg.g2) * previous_a2);
      if (sigma > 0.0) begin
        level = level + sigma * gaussian();
      end
      sample      = int'(level);
      sample      = (sample > 127) ? 127 : (sample < -128) ? -128 : sample;
      y[l]        = YWidth'(sample);
      previous_a2 = previous_a1;
      previous_a1 = a;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    run_cfg            = rfl_reg_pkg::run_cfg_reset(Cfg.fir_taps);
    errors             = 0;
    sent               = 0;
    // Samples ahead of the first word read as zero, which the alternating
    // pattern ending in +1 produces on this target
    first_bubble_cycle = -1;
    previous_a1        = 1;
    previous_a2        = -1;
    rst_n              = 1'b0;
    valid_in           = 1'b0;
    y_in               = '0;
    side_in            = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    while (sent < CheckedWords + 2 * LatencyLimit) begin
      logic      [Lanes-1:0][YWidth-1:0] y;
      logic      [Lanes-1:0]             bits;
      rfl_side_t                         side;
      logic                              bubble;
      bubble = sent >= CleanWords + NoisyWords && $urandom_range(0, 99) < BubblePercent;
      if (bubble) begin
        if (first_bubble_cycle < 0) first_bubble_cycle = cycle + 1;
        valid_in <= 1'b0;
        y_in     <= 'x;
        side_in  <= 'x;
      end else begin
        make_word((sent < CleanWords) ? 0.0 : NoiseSigma, y, bits);
        side = rfl_side_t'($urandom_range(0, 255));
        valid_in <= 1'b1;
        y_in     <= y;
        side_in  <= side;
        bits_sent.push_back(bits);
        sides_sent.push_back(side);
        cycles_sent.push_back(cycle + 1);
        sent++;
      end
      @(posedge clk);
    end
    valid_in <= 1'b0;
    repeat (4) @(posedge clk);

    if (received < CheckedWords) begin
      $display("FAIL only %0d of %0d words came out", received, CheckedWords);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_sova FAILED with %0d errors (P=%0d D=%0d)", errors, Lanes, Cfg.sova_depth);
    end
    $display("tb_sova PASSED: P=%0d D=%0d engines=%0d words=%0d first latency=%0d limit=%0d",
             Lanes, Cfg.sova_depth, Engines, received, first_out_cycle, LatencyLimit);
    $finish;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  initial begin
    if (u_dut.Engines != Engines) begin
      $fatal(1, "DUT builds %0d engines, rfl_sova_engines gives %0d", u_dut.Engines, Engines);
    end
  end

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
  end

  initial received = 0;
  initial first_out_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && valid_out && received < CheckedWords) begin
      logic      [Lanes-1:0] bits;
      rfl_side_t             side;
      int                    sent_cycle;
      bits       = bits_sent.pop_front();
      side       = sides_sent.pop_front();
      sent_cycle = cycles_sent.pop_front();
      if (received == 0) begin
        first_out_cycle = cycle - sent_cycle;
      end
      if (continuous && cycle - sent_cycle > int'(LatencyLimit)) begin
        $display("FAIL word %0d latency %0d above %0d", received, cycle - sent_cycle, LatencyLimit);
        errors++;
      end
      if (side_out != side) begin
        $display("FAIL word %0d sideband %h, expected %h", received, side_out, side);
        errors++;
      end
      for (int l = 0; l < Lanes; l++) begin
        logic signed [LlrWidth-1:0] llr;
        llr = llr_out[l];
        if (llr == 0 || llr == -32 || (llr < 0) != bits[l]) begin
          if (errors < 20) begin
            $display("FAIL word %0d lane %0d LLR %0d for bit %0d", received, l, llr, bits[l]);
          end
          errors++;
        end
      end
      received++;
    end
  end

  // No bubble on the output while the input has been continuous
  assign continuous = first_bubble_cycle < 0 || cycle <= first_bubble_cycle;

  always @(posedge clk) begin
    if (rst_n && received > 0 && continuous && !valid_out) begin
      $display("FAIL output bubble after word %0d", received);
      errors++;
    end
  end

endmodule
