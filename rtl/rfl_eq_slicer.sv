// =============================================================================
// rfl_eq_slicer.sv : equalizer slicer, error and word sideband
// =============================================================================

module rfl_eq_slicer
  import rfl_pkg::*;
#(
    parameter int unsigned Lanes = 8
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    valid_i,
    input  rfl_side_t                               side_i,
    input  logic      [      Lanes-1:0][YWidth-1:0] y_i,
    input  logic      [TargetWidth-1:0]             g0_i,
    input  logic      [TargetWidth-1:0]             g1_i,
    input  logic      [TargetWidth-1:0]             g2_i,
    output logic                                    valid_o,
    output logic      [      Lanes-1:0][YWidth-1:0] y_o,
    output logic      [      Lanes-1:0][YWidth-1:0] yhat_o,
    output logic      [      Lanes-1:0][YWidth-1:0] err_o,
    output rfl_side_t                               side_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LevelWidth  = TargetWidth + 2;
  localparam int unsigned MagWidth    = TargetWidth + 1;
  localparam int unsigned ThreshWidth = MagWidth + 1;
  localparam int unsigned AbsWidth    = YWidth + 1;
  localparam int unsigned DiffWidth   = AbsWidth + 1;
  localparam int unsigned Levels      = 4;

  // valid_i and side_i belong to the equalizer input, y_i to stage 3
  localparam int unsigned Latency     = 5;

  localparam logic signed [DiffWidth-1:0] ErrMax = DiffWidth'(127);
  localparam logic signed [DiffWidth-1:0] ErrMin = -DiffWidth'(128);
  // verilog_format: on

  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [YWidth-1:0] y_t;
  typedef logic [MagWidth-1:0] mag_t;
  typedef logic [ThreshWidth-1:0] thresh_t;
  typedef logic signed [DiffWidth-1:0] diff_t;

  function automatic y_t sat_err(diff_t value);
    if (value > ErrMax) begin
      return YWidth'(ErrMax);
    end else if (value < ErrMin) begin
      return YWidth'(ErrMin);
    end
    return YWidth'(value);
  endfunction

  function automatic mag_t level_mag(logic signed [LevelWidth-1:0] level);
    return MagWidth'($unsigned((level < 0) ? -level : level));
  endfunction

  // ===========================================================================
  // Levels from the target
  // ===========================================================================

  // The eight levels are four magnitudes with both signs. Sorting them and forming their
  // midpoints takes four clocks, so the slicer uses a new target five clocks after it changes.
  level_t [Levels-1:0] level_sum;
  mag_t [Levels-1:0] mag_raw_q;
  mag_t [Levels-1:0] mag_half_q;
  mag_t [Levels-1:0] mag_sorted_q;
  mag_t [Levels-1:0] mag_q;
  thresh_t [Levels-2:0] thresh_q;

  assign level_sum = rfl_target_levels(g0_i, g1_i, g2_i);

  // sorting network, pairs (0,1) (2,3), then (0,2) (1,3), then (1,2)
  mag_t [Levels-1:0] mag_pair;

  always_comb begin
    mag_pair[0] = (mag_raw_q[1] < mag_raw_q[0]) ? mag_raw_q[1] : mag_raw_q[0];
    mag_pair[1] = (mag_raw_q[1] < mag_raw_q[0]) ? mag_raw_q[0] : mag_raw_q[1];
    mag_pair[2] = (mag_raw_q[3] < mag_raw_q[2]) ? mag_raw_q[3] : mag_raw_q[2];
    mag_pair[3] = (mag_raw_q[3] < mag_raw_q[2]) ? mag_raw_q[2] : mag_raw_q[3];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_raw_q    <= '0;
      mag_half_q   <= '0;
      mag_sorted_q <= '0;
      mag_q        <= '0;
      thresh_q     <= '0;
    end else begin
      for (int unsigned k = 0; k < Levels; k++) begin
        mag_raw_q[k] <= level_mag(level_sum[k]);
      end

      mag_half_q[0] <= (mag_pair[2] < mag_pair[0]) ? mag_pair[2] : mag_pair[0];
      mag_half_q[2] <= (mag_pair[2] < mag_pair[0]) ? mag_pair[0] : mag_pair[2];
      mag_half_q[1] <= (mag_pair[3] < mag_pair[1]) ? mag_pair[3] : mag_pair[1];
      mag_half_q[3] <= (mag_pair[3] < mag_pair[1]) ? mag_pair[1] : mag_pair[3];

      mag_sorted_q[0] <= mag_half_q[0];
      mag_sorted_q[1] <= (mag_half_q[2] < mag_half_q[1]) ? mag_half_q[2] : mag_half_q[1];
      mag_sorted_q[2] <= (mag_half_q[2] < mag_half_q[1]) ? mag_half_q[1] : mag_half_q[2];
      mag_sorted_q[3] <= mag_half_q[3];

      mag_q <= mag_sorted_q;
      for (int unsigned k = 0; k < Levels - 1; k++) begin
        thresh_q[k] <= ThreshWidth'(mag_sorted_q[k]) + ThreshWidth'(mag_sorted_q[k+1]);
      end
    end
  end

  // ===========================================================================
  // Stage 4: compare
  // ===========================================================================

  logic [Lanes-1:0][AbsWidth-1:0] y_abs;
  logic [Lanes-1:0][Levels-2:0] above_q;
  diff_t [Lanes-1:0][Levels-1:0] mag_diff_q;
  logic [Lanes-1:0] negative_q;
  y_t [Lanes-1:0] y_s4_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_abs
    assign y_abs[l] = $unsigned(
        ($signed(y_i[l]) < 0) ? -AbsWidth'($signed(y_i[l])) : AbsWidth'($signed(y_i[l]))
    );
  end

  // A value exactly between two magnitudes is not above the midpoint, so it takes the smaller.
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned k = 0; k < Levels - 1; k++) begin
        above_q[l][k] <= {y_abs[l], 1'b0} > (AbsWidth + 1)'(thresh_q[k]);
      end
      for (int unsigned k = 0; k < Levels; k++) begin
        mag_diff_q[l][k] <= $signed(DiffWidth'(y_abs[l])) - $signed(DiffWidth'(mag_q[k]));
      end
      negative_q[l] <= $signed(y_i[l]) < 0;
      y_s4_q[l]     <= $signed(y_i[l]);
    end
  end

  // ===========================================================================
  // Stage 5: select and error
  // ===========================================================================

  mag_t [Levels-1:0] mag_s5_q;
  logic [Lanes-1:0][1:0] pick;

  for (genvar l = 0; l < Lanes; l++) begin : g_pick
    always_comb begin
      case (above_q[l])
        3'b000:  pick[l] = 2'd0;
        3'b001:  pick[l] = 2'd1;
        3'b011:  pick[l] = 2'd2;
        default: pick[l] = 2'd3;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_s5_q <= '0;
    end else begin
      mag_s5_q <= mag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      y_o[l] <= $unsigned(y_s4_q[l]);
      if (negative_q[l]) begin
        yhat_o[l] <= -YWidth'(mag_s5_q[pick[l]]);
        err_o[l]  <= $unsigned(sat_err(-mag_diff_q[l][pick[l]]));
      end else begin
        yhat_o[l] <= YWidth'(mag_s5_q[pick[l]]);
        err_o[l]  <= $unsigned(sat_err(mag_diff_q[l][pick[l]]));
      end
    end
  end

  // ===========================================================================
  // Word valid and sideband
  // ===========================================================================

  logic [Latency-2:0] valid_pipe_q;
  rfl_side_t [Latency-2:0] side_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
      side_pipe_q  <= '0;
      valid_o      <= 1'b0;
      side_o       <= '0;
    end else begin
      valid_pipe_q[0] <= valid_i;
      side_pipe_q[0]  <= side_i;
      for (int unsigned s = 1; s < Latency - 1; s++) begin
        valid_pipe_q[s] <= valid_pipe_q[s-1];
        side_pipe_q[s]  <= side_pipe_q[s-1];
      end
      valid_o <= valid_pipe_q[Latency-2];
      side_o  <= side_pipe_q[Latency-2];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Lanes-1:0] err_exact;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      err_exact[l] = (YWidth + 1)'($signed(err_o[l])) ==
          (YWidth + 1)'($signed(y_o[l])) - (YWidth + 1)'($signed(yhat_o[l]));
    end
  end

  // verilator lint_off SYNCASYNCNET
  a_err_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> &err_exact);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
