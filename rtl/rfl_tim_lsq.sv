// =============================================================================
// rfl_tim_lsq.sv : least-squares phase line of the zero-phase start
// =============================================================================

module rfl_tim_lsq
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t    Cfg        = RflCfgDefault,
    parameter int unsigned MaxSubs    = 32,
    parameter int unsigned SubWidth   = $clog2(MaxSubs + 1),
    parameter int unsigned SumWidth   = 26,
    parameter int unsigned RampWidth  = 30,
    parameter int unsigned PhaseWidth = 16
) (
    input  logic                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         start_i,
    input  logic        [  SubWidth-1:0] subs_i,
    input  logic        [  SubWidth-1:0] gap_i,
    input  logic signed [  SumWidth-1:0] sum_i,
    input  logic signed [ RampWidth-1:0] ramp_i,
    input  logic        [PhaseWidth-1:0] target_angle_i,
    input  logic        [PhaseWidth-1:0] eq_angle_i,
    input  logic signed [           7:0] trim_i,
    input  logic        [OmegaWidth-1:0] omega_nom_i,
    input  logic        [OmegaWidth-1:0] omega_i,
    output logic signed [          23:0] preset_freq_o,
    output logic        [OmegaWidth-3:0] offset_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LogLanes = $clog2(Lanes);
  localparam int unsigned FracWidth = OmegaWidth - 2;
  localparam int unsigned MantWidth = 10;
  localparam int unsigned ChunkWidth = 10;
  localparam int unsigned SlopeWidth = 30;
  localparam int unsigned Stages = 6;

  // Pipeline stages after start_i
  localparam int unsigned StageMoment = 1;
  localparam int unsigned StageScale = 2;
  localparam int unsigned StageScaleSum = 3;
  localparam int unsigned StageNorm = 4;
  localparam int unsigned StageExtrap = 5;
  localparam int unsigned StageSum = 6;

  // Frequency preset and slope limit, 2^-6 in units of 2^-24
  localparam int RhoLimit = 1 << 18;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [SlopeWidth-1:0] slope_t;

  // ===========================================================================
  // Constant tables
  // ===========================================================================

  // A constant k(S) as a 10-bit mantissa and a right shift
  typedef struct packed {
    logic [MantWidth-1:0] mant;
    logic [5:0]           shift;
  } scale_t;

  typedef enum logic [1:0] {
    ScaleSlope,
    ScaleExtrap,
    ScaleMean
  } scale_e;

  // For a run of S sub-windows that ends g sub-windows before the end of the
  // window, the slope in 2^-24 UI per sample is 2N * 96 / (S (S^2 - 1)) and
  // the extrapolation to the jump (8S + 16g + 1 - P) times that, with
  // 2N = sum (2i - S + 1) phi_i. The mean is 1 / S.
  function automatic scale_t scale_of(scale_e kind, int subs, int gap);
    real    count;
    real    spread;
    real    value;
    scale_t result;
    int     shift;
    if (subs < 2) return '0;
    count  = real'(subs);
    spread = count * (count * count - 1.0);
    unique case (kind)
      ScaleSlope:  value = 96.0 / spread;
      ScaleExtrap: value = 96.0 * (8.0 * count + 16.0 * real'(gap) + 1.0 - real'(Lanes)) / spread;
      default:     value = 1.0 / count;
    endcase
    shift = 0;
    while (value * real'(1 << shift) < real'(1 << (MantWidth - 1))) shift++;
    result.mant  = MantWidth'($rtoi(value * real'(1 << shift) + 0.5));
    result.shift = 6'(shift);
    return result;
  endfunction

  typedef scale_t [MaxSubs:0] scale_table_t;
  typedef scale_t [MaxSubs-1:0][MaxSubs:0] extrap_table_t;

  function automatic scale_table_t table_of(scale_e kind);
    scale_table_t values;
    for (int subs = 0; subs <= MaxSubs; subs++) values[subs] = scale_of(kind, subs, 0);
    return values;
  endfunction

  function automatic extrap_table_t extrap_table();
    extrap_table_t values;
    for (int gap = 0; gap < MaxSubs; gap++) begin
      for (int subs = 0; subs <= MaxSubs; subs++) begin
        values[gap][subs] = subs + gap <= MaxSubs ? scale_of(ScaleExtrap, subs, gap) : '0;
      end
    end
    return values;
  endfunction

  localparam scale_table_t SlopeTable = table_of(ScaleSlope);
  localparam scale_table_t MeanTable = table_of(ScaleMean);
  localparam extrap_table_t ExtrapTable = extrap_table();

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================

  // Value times mantissa as three 10-bit chunk products, summed a stage later
  typedef logic signed [ChunkWidth+MantWidth+2:0] part_t;
  typedef part_t [2:0] parts_t;

  function automatic parts_t chunk_products(slope_t value, logic [MantWidth-1:0] mant);
    parts_t parts;
    logic signed [MantWidth:0] factor;
    factor   = $signed({1'b0, mant});
    parts[0] = part_t'($signed({1'b0, value[ChunkWidth-1:0]}) * factor);
    parts[1] = part_t'($signed({1'b0, value[2*ChunkWidth-1:ChunkWidth]}) * factor);
    parts[2] = part_t'($signed(value[SlopeWidth-1:2*ChunkWidth]) * factor);
    return parts;
  endfunction

  function automatic longint chunk_sum(parts_t parts);
    return (longint'(parts[2]) <<< (2 * ChunkWidth)) + (longint'(parts[1]) <<< ChunkWidth)
           + longint'(parts[0]);
  endfunction

  // Rounded arithmetic right shift
  function automatic longint round_shift(longint value, logic [5:0] shift);
    if (shift == '0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int clamp(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic longint clamp_wide(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Table reads as compare-and-select, so synthesis maps them to logic and
  // never to a memory
  function automatic scale_t table_read(scale_table_t values, logic [SubWidth-1:0] subs);
    scale_t value;
    value = '0;
    for (int index = 0; index <= MaxSubs; index++) begin
      if (subs == SubWidth'(index)) value = values[index];
    end
    return value;
  endfunction

  function automatic scale_t extrap_read(logic [SubWidth-1:0] gap, logic [SubWidth-1:0] subs);
    scale_t value;
    value = '0;
    for (int row = 0; row < MaxSubs; row++) begin
      if (gap == SubWidth'(row)) value = table_read(ExtrapTable[row], subs);
    end
    return value;
  endfunction

  // ===========================================================================
  // Stage strobes
  // ===========================================================================

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], start_i};
    end
  end

  // ===========================================================================
  // Solve
  // ===========================================================================

  // The centre phase is at sample 8S - 1/2 of the run. All later terms are
  // in 2^-24 UI and only their value modulo one bit is used.
  logic        [          SubWidth-1:0] moment_subs_q;
  logic        [          SubWidth-1:0] moment_gap_q;
  logic signed [SumWidth-13+SubWidth:0] moment_hi_q;
  logic signed [         13+SubWidth:0] moment_lo_q;
  logic signed [           RampWidth:0] ramp_twice_q;
  sum_t                                 mean_sum_q;
  slope_t                               moment_q;
  scale_t                               extrap_scale_q;
  parts_t      [                   2:0] parts_q;
  longint                               scaled_q       [3];
  phase_t                               centre_q;
  phase_t                               expect_q;
  int                                   rho_q;
  logic        [         FracWidth-1:0] term_slope_q;
  logic        [         FracWidth-1:0] term_phase_q;
  logic        [         FracWidth-1:0] term_nco_q;
  longint                               moment_full;
  logic        [          SubWidth-1:0] sub_count;

  assign sub_count = subs_i - 1'b1;

  // Each unwrap step is below half a bit, so abs(2N) stays below 2^29 and
  // the top chunk of the moment is a signed 10-bit value
  assign moment_full = (longint'(moment_hi_q) <<< 13) + longint'(moment_lo_q)
                       - longint'(ramp_twice_q);

  always_ff @(posedge clk_i) begin
    // 2N = (S - 1) sum - 2 ramp, the product split at bit 13
    if (start_i) begin
      moment_subs_q <= subs_i;
      moment_gap_q <= gap_i;
      moment_hi_q <= $signed(sum_i[SumWidth-1:13]) * $signed({1'b0, sub_count});
      moment_lo_q <= $signed({1'b0, sum_i[12:0]}) * $signed({1'b0, sub_count});
      ramp_twice_q <= $signed({ramp_i, 1'b0});
      mean_sum_q <= sum_i;
      // u_exp = -1/4 turn' + 4 (arg G - arg H) + trim
      expect_q <= phase_t'(16'h8000 + ((target_angle_i - eq_angle_i) << 2) + (phase_t'(trim_i) << 8));
    end
    if (stage_q[StageMoment-1]) begin
      moment_q       <= slope_t'(moment_full);
      extrap_scale_q <= extrap_read(moment_gap_q, moment_subs_q);
    end

    // Constants of S as mantissa products, then their sums and shifts
    if (stage_q[StageScale-1]) begin
      parts_q[ScaleSlope] <= chunk_products(moment_q, table_read(SlopeTable, moment_subs_q).mant);
      parts_q[ScaleExtrap] <= chunk_products(moment_q, extrap_scale_q.mant);
      parts_q[ScaleMean] <= chunk_products(
          slope_t'(mean_sum_q), table_read(MeanTable, moment_subs_q).mant
      );
    end
    if (stage_q[StageScaleSum-1]) begin
      for (int k = 0; k < 3; k++) begin
        scaled_q[k] <= chunk_sum(parts_q[k]);
      end
    end
    if (stage_q[StageNorm-1]) begin
      rho_q <= int'(clamp_wide(
          round_shift(
              scaled_q[ScaleSlope], table_read(SlopeTable, moment_subs_q).shift
          ),
          longint'(RhoLimit)
      ));
      term_slope_q <= FracWidth'(round_shift(scaled_q[ScaleExtrap], extrap_scale_q.shift));
      centre_q <= phase_t'(round_shift(
          scaled_q[ScaleMean], table_read(MeanTable, moment_subs_q).shift
      ));
    end

    if (stage_q[StageExtrap-1]) begin
      term_phase_q  <= FracWidth'(longint'(phase_t'(centre_q - expect_q)) <<< (FracWidth - PhaseWidth));
      // (omega - 1) 2P: lattice drift over the two cycles to the jump
      term_nco_q <= FracWidth'((longint'(omega_i) - (64'sd1 <<< FracWidth)) <<< (LogLanes + 1));
      preset_freq_o <= 24'(clamp((1 << FracWidth) - int'(omega_nom_i) - rho_q, RhoLimit));
    end
    if (stage_q[StageSum-1]) begin
      offset_o <= term_slope_q + term_phase_q + term_nco_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_run_fits;
    @(posedge clk_i) disable iff (!rst_ni)
    start_i |-> subs_i >= SubWidth'(2) && 32'(subs_i) + 32'(gap_i) <= MaxSubs;
  endproperty
  a_run_fits :
  assert property (p_run_fits);

  property p_moment_range;
    @(posedge clk_i) disable iff (!rst_ni)
    stage_q[StageMoment-1] |->
        moment_full < (64'sd1 <<< (SlopeWidth - 1)) && moment_full >= -(64'sd1 <<< (SlopeWidth - 1));
  endproperty
  a_moment_range :
  assert property (p_moment_range);
`endif

endmodule
