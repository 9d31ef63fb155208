// =============================================================================
// rfl_sova_bm.sv : pattern-dependent noise-predictive branch metrics
// =============================================================================

module rfl_sova_bm
  import rfl_pkg::*;
  import rfl_sova_pkg::*;
(
    input  logic                                   clk_i,
    input  y_t                                     y_i,
    input  y_t                                     y1_i,
    input  y_t                                     y2_i,
    input  rfl_pdnp_class_t [PdnpClasses-1:0]      pdnp_i,
    input  pair_sum_t       [PdnpClasses-1:0]      pair_sum_i,
    input  logic            [   Branches-1:0][7:0] branch_m_i,
    output bm_t             [   Branches-1:0]      bm_o
);

  localparam int unsigned BranchesPerClass = Branches / PdnpClasses;
  localparam int unsigned PredShift = 6;
  localparam int unsigned PredRound = 2 ** (PredShift - 1);
  localparam int unsigned WeightedWidth = SquareWidth + 2;


  // ===========================================================================
  // Predictor products
  // ===========================================================================

  // P1 y1 + P2 y2 is summed bit by bit over the two samples, each bit pair
  // selecting 0, P1, P2 or P1 + P2, with the sign bits weighted by -128
  product_t [PdnpClasses-1:0] product_q;
  y_t                         y_delay1_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < PdnpClasses; c++) begin
      product_t [3:0] multiple;
      product_t       total;
      multiple[0] = '0;
      multiple[1] = product_t'(pdnp_i[c].p1);
      multiple[2] = product_t'(pdnp_i[c].p2);
      multiple[3] = product_t'(pair_sum_i[c]);
      total = -(multiple[{y2_i[YWidth-1], y1_i[YWidth-1]}] <<< (YWidth - 1));
      for (int unsigned b = 0; b + 1 < YWidth; b++) begin
        total = total + (multiple[{y2_i[b], y1_i[b]}] <<< b);
      end
      product_q[c] <= total;
    end
    y_delay1_q <= y_i;
  end

  // ===========================================================================
  // Prediction, rounded
  // ===========================================================================

  z_t [PdnpClasses-1:0] prediction_q;
  y_t                   y_delay2_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < PdnpClasses; c++) begin
      product_t rounded;
      rounded = product_q[c] + product_t'(PredRound);
      prediction_q[c] <= z_t'(rounded >>> PredShift);
    end
    y_delay2_q <= y_delay1_q;
  end

  // ===========================================================================
  // Prediction error per class
  // ===========================================================================

  z_t [PdnpClasses-1:0] error_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < PdnpClasses; c++) begin
      error_q[c] <= z_t'($signed(y_delay2_q)) - prediction_q[c];
    end
  end

  // ===========================================================================
  // Distance to the branch constant, clipped magnitude
  // ===========================================================================

  q_t [Branches-1:0] magnitude_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Branches; t++) begin
      z_t distance;
      distance = error_q[t/BranchesPerClass] - z_t'($signed(branch_m_i[t]));
      if (distance >= z_t'(QMax) || distance <= -z_t'(QMax)) begin
        magnitude_q[t] <= q_t'(QMax);
      end else if (distance < 0) begin
        magnitude_q[t] <= q_t'(-distance);
      end else begin
        magnitude_q[t] <= q_t'(distance);
      end
    end
  end

  // ===========================================================================
  // Square
  // ===========================================================================

  square_t [Branches-1:0] square_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Branches; t++) begin
      square_q[t] <= square_t'(magnitude_q[t]) * square_t'(magnitude_q[t]);
    end
  end

  // ===========================================================================
  // Class weight, bias and saturation
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Branches; t++) begin
      logic [WeightedWidth-1:0] weighted;
      logic [              2:0] shift;
      shift = pdnp_i[t/BranchesPerClass].wshift;
      weighted = WeightedWidth'(square_q[t] >> shift) +
                 WeightedWidth'(pdnp_i[t/BranchesPerClass].bias);
      if (pdnp_i[t/BranchesPerClass].wadd) begin
        weighted = weighted + WeightedWidth'(square_q[t] >> ({1'b0, shift} + 4'd1));
      end
      bm_o[t] <= (weighted > WeightedWidth'(BmMax)) ? bm_t'(BmMax) : bm_t'(weighted);
    end
  end

endmodule
