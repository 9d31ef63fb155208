// =============================================================================
// rfl_tim_pattern.sv : data pattern factor of the timing loop
// =============================================================================

module rfl_tim_pattern
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                       eq_valid_i,
    input  logic        [   Cfg.lanes-1:0][YWidth-1:0] eq_yhat_i,
    input  logic                                       rise_i,
    input  logic                                       use_i,
    input  logic signed [ TargetWidth-1:0]             g0_i,
    input  logic signed [ TargetWidth-1:0]             g1_i,
    input  logic signed [ TargetWidth-1:0]             g2_i,
    input  logic        [             1:0]             window_i,
    input  logic        [             7:0]             ref_i,
    input  logic signed [             7:0]             min_i,
    input  logic signed [             7:0]             max_i,
    input  logic        [SlopeEntries-1:0][       3:0] slope_i,
    output logic signed [             7:0]             code_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Quads = Lanes / 4;
  localparam int unsigned LogLanes = $clog2(Lanes);
  localparam int unsigned Levels = 4;
  localparam int unsigned LevelWidth = TargetWidth + 2;
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned QuadWidth = WeightWidth + 2;
  localparam int unsigned WordWidth = WeightWidth + LogLanes;
  localparam int unsigned SumWidth = 16;
  localparam int unsigned BlockWidth = 8;
  localparam int unsigned BaseWords = 32;
  localparam int unsigned LogWidth = 10;

  typedef logic signed [YWidth-1:0] y_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic [2:0] slot_t;
  typedef logic signed [LogWidth-1:0] log_t;

  // ===========================================================================
  // Level magnitudes
  // ===========================================================================

  level_t [Levels-1:0] level_sum;
  level_t [Levels-1:0] level_pos_q;
  level_t [Levels-1:0] level_neg_q;

  assign level_sum = rfl_target_levels(g0_i, g1_i, g2_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_pos_q <= '0;
      level_neg_q <= '0;
    end else begin
      for (int m = 0; m < Levels; m++) begin
        level_pos_q[m] <= level_sum[m] < 0 ? -level_sum[m] : level_sum[m];
        level_neg_q[m] <= level_sum[m] < 0 ? level_sum[m] : -level_sum[m];
      end
    end
  end

  // ===========================================================================
  // Stage 1: slots and table weights
  // ===========================================================================

  // A level that matches none of the magnitudes takes index 3. The slicer
  // never produces one.
  function automatic slot_t slot_of(y_t yhat, level_t [Levels-1:0] pos, level_t [Levels-1:0] neg);
    logic [1:0] index;
    logic       sign;
    sign  = yhat < 0;
    index = 2'd3;
    for (int m = Levels - 1; m >= 0; m--) begin
      if (LevelWidth'(yhat) == (sign ? neg[m] : pos[m])) index = 2'(m);
    end
    return {sign, index};
  endfunction

  slot_t [Lanes-1:0]                slot;
  slot_t                            last_slot_q;
  logic  [Quads-1:0][QuadWidth-1:0] quad_q;
  logic                             use1_q;
  logic                             rise1_q;

  for (genvar k = 0; k < Lanes; k++) begin : g_slot
    assign slot[k] = slot_of(y_t'(eq_yhat_i[k]), level_pos_q, level_neg_q);
  end

  always_ff @(posedge clk_i) begin
    if (eq_valid_i) begin
      last_slot_q <= slot[Lanes-1];
    end
  end

  always_ff @(posedge clk_i) begin
    logic [Lanes-1:0][WeightWidth-1:0] weight;
    weight[0] = slope_i[{slot[0], last_slot_q}];
    for (int k = 1; k < Lanes; k++) begin
      weight[k] = slope_i[{slot[k], slot[k-1]}];
    end
    for (int q = 0; q < Quads; q++) begin
      quad_q[q] <= QuadWidth'(weight[4*q]) + QuadWidth'(weight[4*q+1])
                 + QuadWidth'(weight[4*q+2]) + QuadWidth'(weight[4*q+3]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use1_q  <= 1'b0;
      rise1_q <= 1'b0;
    end else begin
      use1_q  <= use_i;
      rise1_q <= eq_valid_i && rise_i;
    end
  end

  // ===========================================================================
  // Stage 2: block sum
  // ===========================================================================

  logic [ WordWidth-1:0] word_weight;
  logic [  SumWidth-1:0] sum_q;
  logic [BlockWidth-1:0] count_q;
  logic [BlockWidth-1:0] count_last;
  logic                  end2_q;
  logic                  rise2_q;

  always_comb begin
    word_weight = '0;
    for (int q = 0; q < Quads; q++) begin
      word_weight = word_weight + WordWidth'(quad_q[q]);
    end
  end

  assign count_last = BlockWidth'((BaseWords << window_i) - 1);

  always_ff @(posedge clk_i) begin
    if (use1_q) begin
      sum_q <= (count_q == '0 ? '0 : sum_q) + SumWidth'(word_weight);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      end2_q  <= 1'b0;
      rise2_q <= 1'b0;
    end else begin
      rise2_q <= rise1_q;
      end2_q  <= use1_q && count_q == count_last;
      if (rise1_q) begin
        count_q <= '0;
      end else if (use1_q) begin
        count_q <= count_q == count_last ? '0 : count_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Stage 3: log of the block sum
  // ===========================================================================

  log_t ref_log_q;
  log_t sum_log_q;
  logic sum_zero_q;
  logic end3_q;
  logic rise3_q;

  // L(R) + 2 for R = PAT_REF 2P 2^PAT_WINDOW, the rounding term included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_log_q <= '0;
    end else if (ref_i == '0) begin
      ref_log_q <= log_t'(2);
    end else begin
      ref_log_q <= log_t'(rfl_log_code(LogValueWidth'(ref_i))) + log_t'(16 * (LogLanes + 1)) +
          log_t'({window_i, 4'b0000}) + log_t'(2);
    end
  end

  always_ff @(posedge clk_i) begin
    sum_log_q  <= log_t'(rfl_log_code(LogValueWidth'(sum_q)));
    sum_zero_q <= sum_q == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end3_q  <= 1'b0;
      rise3_q <= 1'b0;
    end else begin
      end3_q  <= end2_q;
      rise3_q <= rise2_q;
    end
  end

  // ===========================================================================
  // Stage 4: code
  // ===========================================================================

  log_t rounded;

  assign rounded = (ref_log_q - sum_log_q) >>> 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_o <= '0;
    end else if (rise3_q) begin
      code_o <= '0;
    end else if (end3_q) begin
      if (sum_zero_q || rounded > log_t'(max_i)) begin
        code_o <= max_i;
      end else if (rounded < log_t'(min_i)) begin
        code_o <= min_i;
      end else begin
        code_o <= 8'(rounded);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Lanes % 4 == 0)
    else $error("rfl_tim_pattern: lanes must be a multiple of four");
  end

  property p_rise_use;
    @(posedge clk_i) disable iff (!rst_ni) eq_valid_i && rise_i |-> !use_i;
  endproperty
  a_rise_use :
  assert property (p_rise_use);

  property p_use_valid;
    @(posedge clk_i) disable iff (!rst_ni) use_i |-> eq_valid_i;
  endproperty
  a_use_valid :
  assert property (p_use_valid);
`endif

endmodule
