// =============================================================================
// rfl_sova_bm.sv : pattern-dependent noise-predictive branch metrics
// =============================================================================

module rfl_sova_bm
  import rfl_pkg::*;
  import rfl_sova_pkg::*;
(
    input  logic                                   clk_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the assertions read the reset
    input  logic                                   rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  y_t                                     y_i,
    input  y_t                                     y1_i,
    input  y_t                                     y2_i,
    input  rfl_pdnp_class_t [PdnpClasses-1:0]      pdnp_i,
    input  multiples_t      [PdnpClasses-1:0]      multiples_i,
    input  logic            [   Branches-1:0][7:0] branch_m_i,
    output bm_t             [   Branches-1:0]      bm_o
);

  localparam int unsigned BranchesPerClass = Branches / PdnpClasses;
  localparam int unsigned PredShift = 6;
  localparam int unsigned ErrorSumWidth = 17;
  localparam int unsigned DistanceWidth = ZWidth + 1;
  localparam int unsigned WeightedWidth = BmWidth + 2;

  typedef logic [ErrorSumWidth-1:0] error_sum_t;
  typedef logic signed [ErrorSumWidth-PredShift-1:0] error_t;
  typedef logic signed [DistanceWidth-1:0] distance_t;

  // Offset-binary terms of the prediction error, in the sum below
  localparam multiple_t ZeroOffset = multiple_t'(2 ** (MultipleWidth - 1));

  // Rounding, the ones of the seven negated bit pairs, and the offsets of y
  // and of the eight selected multiples
  localparam int ErrorOffset = (2 ** (PredShift - 1) - 1) + (2 ** (YWidth - 1) - 1) -
                               2 ** (YWidth - 1 + PredShift) -
                               2 ** (MultipleWidth - 1) * (2 ** YWidth - 1);

  // Error values beyond these limits saturate every branch of the class
  localparam error_t ErrorHigh = error_t'(2 ** (ZWidth - 1) - 1);
  localparam error_t ErrorLow = error_t'(-(2 ** (ZWidth - 1)));

  // ===========================================================================
  // Sample delay
  // ===========================================================================

  y_t [1:0][2:0] samples_q;

  always_ff @(posedge clk_i) begin
    samples_q[0] <= {y2_i, y1_i, y_i};
    samples_q[1] <= samples_q[0];
  end

  // ===========================================================================
  // Prediction error per class
  // ===========================================================================

  // z = y - ((P1 y1 + P2 y2 + 32) >>> 6) is taken as (64 y + 31 - P1 y1 - P2 y2) >>> 6.
  // Each bit pair of y1 and y2 selects 0, P1, P2 or P1 + P2. The sign pair
  // weighs -128 and enters as selected, and the other pairs are negated as
  // their inverse plus one. The terms are in offset binary, whose bitwise
  // inverse is the offset binary of the inverse, so no sign bit is extended.
  // All offsets and ones are gathered in ErrorOffset.
  z_t [PdnpClasses-1:0] error_q;
  y_t                   sample;
  y_t                   sample1;
  y_t                   sample2;

  assign {sample2, sample1, sample} = samples_q[1];

  multiple_t [PdnpClasses-1:0][3:0] pair_table;

  always_comb begin
    for (int unsigned c = 0; c < PdnpClasses; c++) begin
      pair_table[c] = {multiples_i[c], ZeroOffset};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < PdnpClasses; c++) begin
      error_sum_t total;
      error_t     error;
      total = error_sum_t'(ErrorOffset) +
              (error_sum_t'({~sample[YWidth-1], sample[YWidth-2:0]}) << PredShift) +
              (error_sum_t'(pair_table[c][{sample2[YWidth-1], sample1[YWidth-1]}]) << (YWidth - 1));
      for (int unsigned b = 0; b + 1 < YWidth; b++) begin
        multiple_t negated;
        negated = ~pair_table[c][{sample2[b], sample1[b]}];
        total   = total + (error_sum_t'(negated) << b);
      end
      error = total[ErrorSumWidth-1:PredShift];
      if (error > ErrorHigh) begin
        error_q[c] <= z_t'(ErrorHigh);
      end else if (error < ErrorLow) begin
        error_q[c] <= z_t'(ErrorLow);
      end else begin
        error_q[c] <= z_t'(error);
      end
    end
  end

  // ===========================================================================
  // Distance to the branch constant, clipped magnitude
  // ===========================================================================

  // The magnitude is the ones' complement plus the sign, and the clip to
  // QMax is decided on the ones' complement
  q_t [Branches-1:0] magnitude_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Branches; t++) begin
      distance_t distance;
      distance_t ones;
      logic      negative;
      logic      clipped;
      distance = distance_t'(error_q[t/BranchesPerClass]) - distance_t'($signed(branch_m_i[t]));
      negative = distance[DistanceWidth-1];
      ones     = distance ^ {DistanceWidth{negative}};
      clipped  = ones[DistanceWidth-1:QWidth] != '0 || (&ones[QWidth-1:1] && (ones[0] || negative));
      magnitude_q[t] <= clipped ? q_t'(QMax) : ones[QWidth-1:0] + q_t'(negative);
    end
  end

  // ===========================================================================
  // Square, shifted by the class weight
  // ===========================================================================

  // Only the eight bits below the saturation of BM are kept, with a flag for
  // any bit above them
  bm_t  [Branches-1:0] shifted_q;
  logic [Branches-1:0] over_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Branches; t++) begin
      square_t square;
      square_t shifted;
      square  = square_t'(magnitude_q[t]) * square_t'(magnitude_q[t]);
      shifted = square >> pdnp_i[t/BranchesPerClass].wshift;
      shifted_q[t] <= shifted[BmWidth-1:0];
      over_q[t]    <= shifted[SquareWidth-1:BmWidth] != '0;
    end
  end

  // ===========================================================================
  // Class weight, bias and saturation
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Branches; t++) begin
      logic [WeightedWidth-1:0] weighted;
      weighted = WeightedWidth'(shifted_q[t]) + WeightedWidth'(pdnp_i[t/BranchesPerClass].bias) +
                 (pdnp_i[t/BranchesPerClass].wadd ? WeightedWidth'(shifted_q[t] >> 1) : '0);
      if (over_q[t] || weighted[WeightedWidth-1:BmWidth] != '0) begin
        bm_o[t] <= bm_t'(BmMax);
      end else begin
        bm_o[t] <= weighted[BmWidth-1:0];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (2 ** (ZWidth - 1) - 2 ** 7 >= QMax)
    else $fatal(1, "saturated class error too narrow for the branch constants");
  end

  // Class error in plain integers from the same multiples, checked whenever
  // the pair sum matches its two halves
  function automatic int offset_value(multiple_t value);
    return int'($signed({~value[MultipleWidth-1], value[MultipleWidth-2:0]}));
  endfunction

  z_t   [PdnpClasses-1:0] reference;
  logic [PdnpClasses-1:0] consistent;
  z_t   [PdnpClasses-1:0] reference_q;
  logic [PdnpClasses-1:0] consistent_q;

  always_comb begin
    for (int unsigned c = 0; c < PdnpClasses; c++) begin
      int p1;
      int p2;
      int sum;
      int z;
      p1 = offset_value(multiples_i[c][0]);
      p2 = offset_value(multiples_i[c][1]);
      sum = p1 * int'($signed(sample1)) + p2 * int'($signed(sample2));
      z = int'($signed(sample)) - ((sum + 2 ** (PredShift - 1)) >>> PredShift);
      z = (z > int'(ErrorHigh)) ? int'(ErrorHigh) : (z < int'(ErrorLow)) ? int'(ErrorLow) : z;
      reference[c] = z_t'(z);
      consistent[c] = offset_value(multiples_i[c][2]) == p1 + p2 &&
          !$isunknown({samples_q[1], multiples_i[c]});
    end
  end

  always_ff @(posedge clk_i) begin
    reference_q <= reference;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consistent_q <= '0;
    end else begin
      consistent_q <= consistent;
    end
  end

  for (genvar c = 0; c < PdnpClasses; c++) begin : g_check
    a_error_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     consistent_q[c] |-> error_q[c] == reference_q[c])
    else $error("class %0d error %0d differs from %0d", c, error_q[c], reference_q[c]);
  end
`endif

endmodule
