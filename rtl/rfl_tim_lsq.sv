// =============================================================================
// rfl_tim_lsq.sv : least-squares phase line of the zero-phase start
// =============================================================================

module rfl_tim_lsq
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t    Cfg         = RflCfgDefault,
    parameter int unsigned MaxSubs     = 32,
    parameter int unsigned SubWidth    = $clog2(MaxSubs + 1),
    parameter int unsigned SumWidth    = 26,
    parameter int unsigned RampWidth   = 31,
    parameter int unsigned PhaseWidth  = 16,
    parameter int unsigned FirstWidth  = 9,
    parameter int unsigned SecondWidth = 14,
    parameter int unsigned ExtentWidth = 16,
    parameter int unsigned MinRun      = 6
) (
    input  logic                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                          set_start_i,
    input  logic        [   SubWidth-1:0] count_i,
    input  logic        [ FirstWidth-1:0] first_i,
    input  logic        [SecondWidth-1:0] second_i,
    input  logic signed [ExtentWidth-1:0] extent_i,
    input  logic                          start_i,
    input  logic                          nominal_i,
    input  logic                          general_i,
    input  logic        [   SubWidth-1:0] subs_i,
    input  logic        [   SubWidth-1:0] gap_i,
    input  logic signed [   SumWidth-1:0] sum_i,
    input  logic signed [  RampWidth-1:0] ramp_i,
    input  logic        [ PhaseWidth-1:0] target_angle_i,
    input  logic        [ PhaseWidth-1:0] eq_angle_i,
    input  logic signed [            7:0] trim_i,
    input  logic        [ OmegaWidth-1:0] omega_nom_i,
    input  logic        [ OmegaWidth-1:0] omega_i,
    output logic signed [           23:0] preset_freq_o,
    output logic        [ OmegaWidth-3:0] offset_o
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
  localparam int unsigned SetStages = 5;
  localparam int unsigned DetWidth = SubWidth + SecondWidth;
  localparam int unsigned DistWidth = ExtentWidth + 1;
  localparam int unsigned SplitWidth = 9;

  // The general moment is dropped by MomentDrop bits to fit the chunk products
  localparam int unsigned MomentDrop = 6;

  // Distance to the jump carries DistFrac fraction bits
  localparam int unsigned DistFrac = 4;

  // Pipeline stages after start_i
  localparam int unsigned StageMoment = 1;
  localparam int unsigned StageCombine = 2;
  localparam int unsigned StageScale = 3;
  localparam int unsigned StageScaleSum = 4;
  localparam int unsigned StageNorm = 5;
  localparam int unsigned StageSum = 6;

  // Pipeline stages of the clean-set scales after set_start_i
  localparam int unsigned SetDet = 1;
  localparam int unsigned SetNormalize = 2;
  localparam int unsigned SetRecip = 3;
  localparam int unsigned SetProduct = 4;
  localparam int unsigned SetScale = 5;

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
  // 2N = sum (2i - S + 1) phi_i. The mean is 1 / S, also for S = 1.
  function automatic scale_t scale_of(scale_e kind, int subs, int gap);
    real    count;
    real    spread;
    real    value;
    scale_t result;
    int     shift;
    if (subs < 2 && !(kind == ScaleMean && subs == 1)) return '0;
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

  // 2^19 / (512 + k + 1/2), the reciprocal of a 10-bit mantissa taken at
  // the middle of its step
  typedef logic [MantWidth-1:0] recip_table_t[1<<(MantWidth-1)];

  function automatic recip_table_t recip_table();
    recip_table_t values;
    for (int k = 0; k < (1 << (MantWidth - 1)); k++) begin
      values[k] = MantWidth'($rtoi(524288.0 / (512.5 + real'(k)) + 0.5));
    end
    return values;
  endfunction

  localparam scale_table_t SlopeTable = table_of(ScaleSlope);
  localparam recip_table_t RecipTable = recip_table();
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

  function automatic logic [MantWidth-1:0] recip_read(logic [MantWidth-2:0] index);
    logic [MantWidth-1:0] value;
    value = '0;
    for (int k = 0; k < (1 << (MantWidth - 1)); k++) begin
      if (index == (MantWidth - 1)'(k)) value = RecipTable[k];
    end
    return value;
  endfunction

  // Leading one and the 10 bits from it, truncated
  function automatic int leading_one(longint value);
    int position;
    position = 0;
    for (int k = 0; k < 40; k++) begin
      if (value[k]) position = k;
    end
    return position;
  endfunction

  function automatic logic [MantWidth-1:0] mantissa_of(longint value, int position);
    if (position >= MantWidth - 1) return MantWidth'(value >> (position - (MantWidth - 1)));
    return MantWidth'(value << ((MantWidth - 1) - position));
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

  logic [   Stages-1:0] stage_q;
  logic [SetStages-1:0] set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      set_q   <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], start_i};
      set_q   <= {set_q[SetStages-2:0], set_start_i};
    end
  end

  // ===========================================================================
  // Scales of a clean set
  // ===========================================================================

  // With y counted back from the last sub-window of the window, the line
  // over n clean sub-windows has the determinant D = n Σy² - (Σy)² and its
  // centre lies E / n samples before the jump. The slope scale 1024 / D is
  // read from a reciprocal table on the 10 leading bits of D, and the
  // extrapolation scale is that times E / n, renormalized. The moments are
  // final a few clocks after the last word of the window, so the scales are
  // ready before the phase sums are.
  logic        [ SubWidth+SecondWidth-1:0] square_sum_q;
  logic        [         2*FirstWidth-1:0] first_square_q;
  logic signed [ExtentWidth-8+MantWidth:0] dist_hi_q;
  logic signed [            8+MantWidth:0] dist_lo_q;
  logic        [                      5:0] dist_shift_q;
  logic        [             DetWidth-1:0] det_q;
  logic signed [            DistWidth-1:0] dist_q;
  logic        [            MantWidth-2:0] det_index_q;
  logic        [                      5:0] det_exp_q;
  logic        [            MantWidth-1:0] dist_mant_q;
  logic        [                      5:0] dist_exp_q;
  logic        [            MantWidth-1:0] recip_q;
  logic        [          2*MantWidth-1:0] product_q;
  logic        [            MantWidth-1:0] product_recip_q;
  logic        [                      5:0] product_det_exp_q;
  logic        [                      5:0] product_dist_exp_q;
  scale_t                                  set_slope_q;
  logic        [            MantWidth-1:0] set_extrap_mant_q;
  logic signed [                      6:0] set_extrap_shift_q;
  logic                                    set_ready_q;
  scale_t                                  count_mean;

  assign count_mean = table_read(MeanTable, count_i);

  always_ff @(posedge clk_i) begin
    // n Σy², (Σy)², E times the mantissa of 1 / n in two chunks
    if (set_start_i) begin
      square_sum_q   <= count_i * second_i;
      first_square_q <= first_i * first_i;
      dist_hi_q      <= $signed(extent_i[ExtentWidth-1:8]) * $signed({1'b0, count_mean.mant});
      dist_lo_q      <= $signed({1'b0, extent_i[7:0]}) * $signed({1'b0, count_mean.mant});
      dist_shift_q   <= count_mean.shift - 6'(DistFrac);
    end

    // D and the distance in samples
    if (set_q[SetDet-1]) begin
      det_q <= DetWidth'(square_sum_q) - DetWidth'(first_square_q);
      dist_q <= DistWidth'(round_shift(
          (longint'(dist_hi_q) <<< 8) + longint'(dist_lo_q), dist_shift_q
      ));
    end

    // Leading ones
    if (set_q[SetNormalize-1]) begin
      det_exp_q   <= 6'(leading_one(longint'(det_q)));
      det_index_q <= (MantWidth - 1)'(mantissa_of(longint'(det_q), leading_one(longint'(det_q))));
      if (dist_q > 0) begin
        dist_exp_q  <= 6'(leading_one(longint'(dist_q)));
        dist_mant_q <= mantissa_of(longint'(dist_q), leading_one(longint'(dist_q)));
      end else begin
        dist_exp_q  <= '0;
        dist_mant_q <= '0;
      end
    end

    if (set_q[SetRecip-1]) begin
      recip_q            <= recip_read(det_index_q);
      product_det_exp_q  <= det_exp_q;
      product_dist_exp_q <= dist_exp_q;
    end
    if (set_q[SetProduct-1]) begin
      product_q       <= recip_q * dist_mant_q;
      product_recip_q <= recip_q;
    end

    // 1024 / D = recip 2^-e, and recip times the distance back to 10 bits
    if (set_q[SetScale-1]) begin
      set_slope_q.mant  <= product_recip_q;
      set_slope_q.shift <= product_det_exp_q;
      if (product_q[2*MantWidth-1]) begin
        set_extrap_mant_q <= product_q[2*MantWidth-1:MantWidth] + MantWidth'(product_q[MantWidth-1])
                             | {MantWidth{&product_q[2*MantWidth-1:MantWidth]}};
        set_extrap_shift_q <= 7'(product_det_exp_q) + 7'(DistFrac + MantWidth - 1 - MantWidth)
                              - 7'(product_dist_exp_q);
      end else begin
        set_extrap_mant_q <= product_q[2*MantWidth-2:MantWidth-1] + MantWidth'(product_q[MantWidth-2])
                             | {MantWidth{&product_q[2*MantWidth-2:MantWidth-1]}};
        set_extrap_shift_q <= 7'(product_det_exp_q) + 7'(DistFrac + MantWidth - 1 - (MantWidth - 1))
                              - 7'(product_dist_exp_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_ready_q <= 1'b0;
    end else if (set_start_i) begin
      set_ready_q <= 1'b0;
    end else if (set_q[SetScale-1]) begin
      set_ready_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Solve
  // ===========================================================================

  // The run's centre phase is at sample 8S - 1/2 of the run. All later terms
  // are in 2^-24 UI and only their value modulo one bit is used.
  typedef logic signed [SplitWidth+FirstWidth+1:0] first_part_t;
  typedef logic signed [RampWidth-2*SplitWidth+SubWidth:0] count_part_t;
  typedef logic signed [RampWidth-2*SplitWidth+SubWidth+1:0] diff_t;

  logic                                 general_q;
  logic        [          SubWidth-1:0] moment_subs_q;
  logic        [          SubWidth-1:0] moment_gap_q;
  logic signed [SumWidth-13+SubWidth:0] moment_hi_q;
  logic signed [         13+SubWidth:0] moment_lo_q;
  logic signed [           RampWidth:0] ramp_twice_q;
  first_part_t [                   2:0] first_part_q;
  count_part_t [                   2:0] count_part_q;
  diff_t       [                   2:0] diff_q;
  slope_t                               run_moment_q;
  sum_t                                 mean_sum_q;
  slope_t                               moment_q;
  scale_t                               extrap_scale_q;
  parts_t      [                   2:0] parts_q;
  longint                               scaled_q         [3];
  phase_t                               centre_q;
  phase_t                               expect_q;
  int                                   rho_q;
  logic        [         FracWidth-1:0] term_slope_q;
  logic        [         FracWidth-1:0] term_other_q;
  logic                                 nominal_q;
  logic        [         FracWidth-1:0] term_nominal_q;
  logic signed [          OmegaWidth:0] rho_nominal;
  logic        [          SubWidth+3:0] nominal_distance;
  longint                               moment_full;
  longint                               moment_wide;
  logic        [          SubWidth-1:0] sub_count;
  scale_t                               slope_scale;
  logic        [         MantWidth-1:0] extrap_mant;
  logic signed [                   6:0] extrap_shift;
  logic        [                   2:0] extrap_left;

  assign sub_count = subs_i - 1'b1;
  assign rho_nominal = (OmegaWidth + 1)'(1 << FracWidth) - $signed({1'b0, omega_nom_i});
  assign nominal_distance = {gap_i, 4'b1001} - (SubWidth + 4)'(Lanes);

  // Each unwrap step is below half a bit, so abs(2N) stays below 2^29 and
  // the top chunk of the moment is a signed 10-bit value
  assign moment_full = (longint'(moment_hi_q) <<< 13) + longint'(moment_lo_q)
                       - longint'(ramp_twice_q);

  // n Σiφ - Σi Σφ = Σy·Σφ - n·ramp, from 9-bit chunks of both sums
  assign moment_wide = (longint'(diff_q[2]) <<< (2 * SplitWidth)) + (longint'(diff_q[1]) <<< SplitWidth)
                       + longint'(diff_q[0]);

  assign slope_scale = general_q ? set_slope_q : table_read(SlopeTable, moment_subs_q);
  assign extrap_mant = general_q ? set_extrap_mant_q : extrap_scale_q.mant;

  // A fitted clean set holds at least MinRun sub-windows, so its
  // extrapolation scale is below 2^7 and a left shift of up to 7 covers it
  assign extrap_shift = general_q ? set_extrap_shift_q : $signed({1'b0, extrap_scale_q.shift});
  assign extrap_left = 3'(-extrap_shift);

  always_ff @(posedge clk_i) begin
    // 2N = (S - 1) sum - 2 ramp, the product split at bit 13
    if (start_i) begin
      general_q <= general_i;
      moment_subs_q <= subs_i;
      moment_gap_q <= gap_i;
      moment_hi_q <= $signed(sum_i[SumWidth-1:13]) * $signed({1'b0, sub_count});
      moment_lo_q <= $signed({1'b0, sum_i[12:0]}) * $signed({1'b0, sub_count});
      ramp_twice_q <= $signed({ramp_i, 1'b0});
      for (int k = 0; k < 3; k++) begin
        logic signed [SplitWidth:0] sum_chunk;
        logic signed [RampWidth-2*SplitWidth:0] ramp_chunk;
        if (k == 2) begin
          sum_chunk = (SplitWidth + 1)'($signed(sum_i[SumWidth-1:2*SplitWidth]));
          ramp_chunk = (RampWidth - 2 * SplitWidth + 1)'($signed(ramp_i[RampWidth-1:2*SplitWidth]));
        end else begin
          sum_chunk = $signed({1'b0, sum_i[k*SplitWidth+:SplitWidth]});
          ramp_chunk = (RampWidth - 2 * SplitWidth + 1)
              '($signed({1'b0, ramp_i[k*SplitWidth+:SplitWidth]}));
        end
        first_part_q[k] <= sum_chunk * $signed({1'b0, first_i});
        count_part_q[k] <= ramp_chunk * $signed({1'b0, count_i});
      end
      mean_sum_q <= sum_i;
      // A single sub-window is carried to the jump at omega_nom, in place of
      // the fitted slope. Its distance is 16g + 9 - P samples.
      nominal_q <= nominal_i;
      term_nominal_q <= FracWidth'(rho_nominal * $signed({1'b0, nominal_distance}));
      // u_exp = -1/4 turn' + 4 (arg G - arg H) + trim
      expect_q <= phase_t'(16'h8000 + ((target_angle_i - eq_angle_i) << 2) + (phase_t'(trim_i) << 8));
    end
    if (stage_q[StageMoment-1]) begin
      run_moment_q   <= slope_t'(moment_full);
      extrap_scale_q <= extrap_read(moment_gap_q, moment_subs_q);
      for (int k = 0; k < 3; k++) begin
        diff_q[k] <= diff_t'(first_part_q[k]) - diff_t'(count_part_q[k]);
      end
    end
    if (stage_q[StageCombine-1]) begin
      moment_q <= general_q ? slope_t'(moment_wide >>> MomentDrop) : run_moment_q;
    end

    // Scales as mantissa products, then their sums and shifts
    if (stage_q[StageScale-1]) begin
      parts_q[ScaleSlope] <= chunk_products(moment_q, slope_scale.mant);
      parts_q[ScaleExtrap] <= chunk_products(moment_q, extrap_mant);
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
          round_shift(scaled_q[ScaleSlope], slope_scale.shift), longint'(RhoLimit)
      ));
      if (nominal_q) begin
        term_slope_q <= term_nominal_q;
      end else if (extrap_shift < 0) begin
        term_slope_q <= FracWidth'(scaled_q[ScaleExtrap] <<< extrap_left);
      end else begin
        term_slope_q <= FracWidth'(round_shift(scaled_q[ScaleExtrap], extrap_shift[5:0]));
      end
      centre_q <= phase_t'(round_shift(
          scaled_q[ScaleMean], table_read(MeanTable, moment_subs_q).shift
      ));
      // (omega - 1) 2P is the lattice drift over the two cycles to the jump
      term_other_q <= FracWidth'((longint'(omega_i) - (64'sd1 <<< FracWidth)) <<< (LogLanes + 1))
                      - FracWidth'(longint'(expect_q) <<< (FracWidth - PhaseWidth));
    end

    if (stage_q[StageSum-1]) begin
      offset_o <= term_slope_q + FracWidth'(longint'(centre_q) <<< (FracWidth - PhaseWidth))
                  + term_other_q;
      preset_freq_o <= 24'(clamp((1 << FracWidth) - int'(omega_nom_i) - rho_q, RhoLimit));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_run_fits;
    @(posedge clk_i) disable iff (!rst_ni)
    start_i |-> subs_i >= SubWidth'(nominal_i ? 1 : 2) && 32'(subs_i) + 32'(gap_i) <= MaxSubs;
  endproperty
  a_run_fits :
  assert property (p_run_fits);

  // The nominal jump takes one sub-window and no fitted slope
  property p_nominal_single;
    @(posedge clk_i) disable iff (!rst_ni)
    start_i && nominal_i |-> subs_i == SubWidth'(1) && !general_i && ramp_i == '0;
  endproperty
  a_nominal_single :
  assert property (p_nominal_single);

  property p_moment_range;
    @(posedge clk_i) disable iff (!rst_ni)
    stage_q[StageMoment-1] && !general_q |->
        moment_full < (64'sd1 <<< (SlopeWidth - 1)) && moment_full >= -(64'sd1 <<< (SlopeWidth - 1));
  endproperty
  a_moment_range :
  assert property (p_moment_range);

  property p_wide_range;
    @(posedge clk_i) disable iff (!rst_ni)
    stage_q[StageCombine-1] && general_q |->
        moment_wide < (64'sd1 <<< (SlopeWidth + MomentDrop - 1))
        && moment_wide >= -(64'sd1 <<< (SlopeWidth + MomentDrop - 1));
  endproperty
  a_wide_range :
  assert property (p_wide_range);

  // The clean-set scales are in place when the fit reads them
  property p_set_ready;
    @(posedge clk_i) disable iff (!rst_ni)
    stage_q[StageScale-1] && general_q |-> set_ready_q && !(|set_q) && !set_start_i;
  endproperty
  a_set_ready :
  assert property (p_set_ready);

  property p_left_shift;
    @(posedge clk_i) disable iff (!rst_ni)
    stage_q[StageNorm-1] && general_q && count_i >= SubWidth'(MinRun) |-> extrap_shift >= -7;
  endproperty
  a_left_shift :
  assert property (p_left_shift);

  property p_set_positive;
    @(posedge clk_i) disable iff (!rst_ni)
    set_q[SetNormalize-1] && count_i >= SubWidth'(2) |-> det_q > 0 && dist_q > 0;
  endproperty
  a_set_positive :
  assert property (p_set_positive);
`endif

endmodule
