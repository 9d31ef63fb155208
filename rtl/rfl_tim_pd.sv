// =============================================================================
// rfl_tim_pd.sv : Mueller-Muller phase detector with blanking
// =============================================================================

module rfl_tim_pd
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                                                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                     out_valid_i,
    input  logic                                                     out_rise_i,
    input  logic                                                     out_settled_i,
    input  logic                                                     eq_valid_i,
    input  logic        [                 Cfg.lanes-1:0][YWidth-1:0] eq_y_i,
    input  logic        [                 Cfg.lanes-1:0][YWidth-1:0] eq_yhat_i,
    input  logic signed [               TargetWidth-1:0]             g0_i,
    input  logic signed [               TargetWidth-1:0]             g1_i,
    input  logic signed [               TargetWidth-1:0]             g2_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only rg, rise and hold matter here
    input  rfl_side_t                                                eq_side_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                     hang_en_i,
    input  logic        [                           1:0]             frac_i,
    input  logic                                                     mask_en_i,
    input  logic        [              SlopeEntries-1:0][       3:0] slope_i,
    output logic                                                     hang_o,
    output logic                                                     hang_late_o,
    output logic                                                     err_valid_o,
    output logic signed [2*YWidth+$clog2(Cfg.lanes)+1:0]             err_o,
    output logic signed [2*YWidth+$clog2(Cfg.lanes)+4:0]             scaled_o,
    output logic                                                     frag_rise_o,
    output logic                                                     use_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Pairs = Lanes / 2;
  localparam int unsigned ProdWidth = 2 * YWidth;
  localparam int unsigned PairWidth = ProdWidth + 2;
  localparam int unsigned ErrWidth = ProdWidth + $clog2(Lanes) + 2;
  localparam int unsigned ScaledWidth = ErrWidth + 3;
  localparam int unsigned IndexWidth = 12;
  localparam int unsigned IndexMax = 2 ** IndexWidth - 1;
  localparam int unsigned Levels = 4;
  localparam int unsigned LevelWidth = TargetWidth + 2;
  localparam int unsigned MagWidth = TargetWidth + 1;
  localparam int unsigned AbsWidth = YWidth + 1;
  localparam int unsigned MirrorWidth = AbsWidth + 2;
  localparam int unsigned WeightWidth = 4;

  // Hang-up span after a zero jump: 32/P + 1 words from the first word the
  // loop takes, the lanes that make a word hung, the hung words that move
  // the NCO, and the words the loop then leaves out. The move reaches the NCO
  // 13 clocks after the NCO decision of the last hung word, so up to 12 words
  // after it were interpolated before the move and one more can mix both
  // sides of it.
  localparam int unsigned HangSpan = 32 / Lanes + 1;
  localparam int unsigned HangLanes = Lanes / 4 + 1;
  localparam int unsigned HangNeed = 3;
  localparam int unsigned HangBlank = 16;
  localparam int unsigned SpanWidth = $clog2(HangSpan + 1);
  localparam int unsigned NeedWidth = $clog2(HangNeed + 1);
  localparam int unsigned LaneCountWidth = $clog2(Lanes + 1);
  localparam int unsigned HangBlankWidth = $clog2(HangBlank + 1);
  localparam int unsigned VoteWidth = $clog2(HangSpan * Lanes + 1) + 1;

  typedef logic signed [YWidth-1:0] y_t;
  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [MagWidth-1:0] mag_t;
  typedef logic [AbsWidth-1:0] abs_t;
  typedef logic signed [MirrorWidth-1:0] mirror_t;
  typedef logic [2:0] slot_t;
  typedef logic signed [VoteWidth-1:0] vote_t;

  function automatic abs_t magnitude(y_t value);
    logic signed [AbsWidth-1:0] wide;
    wide = AbsWidth'(value);
    return abs_t'(wide < 0 ? -wide : wide);
  endfunction

  // A level that matches none of the magnitudes takes index 3, as in the
  // pattern code
  function automatic slot_t slot_of(y_t yhat, mag_t [Levels-1:0] mag);
    logic [1:0] index;
    index = 2'd3;
    for (int m = Levels - 1; m >= 0; m--) begin
      if (magnitude(yhat) == AbsWidth'(mag[m])) index = 2'(m);
    end
    return {yhat < 0, index};
  endfunction

  function automatic mag_t level_magnitude(logic [LevelWidth-1:0] level);
    logic signed [LevelWidth-1:0] value;
    value = $signed(level);
    return mag_t'(value < 0 ? -value : value);
  endfunction

  // ===========================================================================
  // Blanking
  // ===========================================================================

  // Words leave in order and come back from the equalizer in order. The
  // first settled word of a fragment is counted from the rise on the way
  // out, and the returning words of the same fragment are compared with it.
  index_t out_index_q;
  index_t settle_index_q;
  logic   settle_known_q;
  index_t eq_index_q;
  index_t eq_index;
  logic   eq_settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q    <= '0;
      settle_index_q <= '0;
      settle_known_q <= 1'b0;
    end else if (out_valid_i) begin
      if (out_rise_i) begin
        out_index_q    <= index_t'(1);
        settle_index_q <= '0;
        settle_known_q <= out_settled_i;
      end else begin
        if (out_index_q != index_t'(IndexMax)) begin
          out_index_q <= out_index_q + 1'b1;
        end
        if (!settle_known_q && out_settled_i) begin
          settle_index_q <= out_index_q;
          settle_known_q <= 1'b1;
        end
      end
    end
  end

  assign eq_index   = eq_side_i.rise ? '0 : eq_index_q;
  assign eq_settled = settle_known_q && eq_index >= settle_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_index_q <= '0;
    end else if (eq_valid_i && eq_index != index_t'(IndexMax)) begin
      eq_index_q <= eq_index + 1'b1;
    end
  end

  // ===========================================================================
  // Level magnitudes
  // ===========================================================================

  logic [Levels-1:0][LevelWidth-1:0] level_sum;
  mag_t [Levels-1:0]                 mag_q;

  assign level_sum = rfl_target_levels(g0_i, g1_i, g2_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_q <= '0;
    end else begin
      for (int k = 0; k < Levels; k++) begin
        mag_q[k] <= level_magnitude(level_sum[k]);
      end
    end
  end

  // ===========================================================================
  // Lane mask
  // ===========================================================================

  // A lane whose level pair has TIM_SLOPE weight 0 adds nothing to the word
  // sum while PD_MASK is set. Such pairs carry no timing information on long
  // runs and only add noise. The pair is formed from the slicer levels, as in
  // the pattern code, so a tie is masked by the pair of its smaller level.
  logic  [SlopeEntries-1:0] silent_q;
  slot_t [       Lanes-1:0] slot;
  slot_t                    last_slot_q;
  logic  [       Lanes-1:0] lane_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silent_q <= '0;
    end else begin
      for (int i = 0; i < SlopeEntries; i++) begin
        silent_q[i] <= mask_en_i && slope_i[i] == WeightWidth'(0);
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_slot
    assign slot[l] = slot_of(y_t'(eq_yhat_i[l]), mag_q);
  end

  always_ff @(posedge clk_i) begin
    if (eq_valid_i) begin
      last_slot_q <= slot[Lanes-1];
    end
  end

  always_ff @(posedge clk_i) begin
    lane_mask_q[0] <= silent_q[{slot[0], last_slot_q}];
    for (int k = 1; k < Lanes; k++) begin
      lane_mask_q[k] <= silent_q[{slot[k], slot[k-1]}];
    end
  end

  // ===========================================================================
  // Decisions at ties
  // ===========================================================================

  // The slicer gives a y exactly between two level magnitudes the smaller
  // one. On the integer y this happens in a few percent of the samples and
  // cuts the detector gain by about a fifth, so the phase runs further from
  // the bit centre on a frequency error and the loop can slip. Such a tie
  // takes the midpoint (y itself) as its decision here, which is the mean of
  // the two choices and restores the S-curve of an unquantized slicer.
  y_t [Lanes-1:0] decision;

  for (genvar l = 0; l < Lanes; l++) begin : g_tie
    abs_t    y_abs;
    abs_t    yhat_abs;
    mirror_t mirror;
    logic    tie;

    assign y_abs    = magnitude(y_t'(eq_y_i[l]));
    assign yhat_abs = magnitude(y_t'(eq_yhat_i[l]));
    assign mirror = $signed({1'b0, y_abs, 1'b0}) - $signed(MirrorWidth'(yhat_abs));

    always_comb begin
      tie = 1'b0;
      for (int k = 0; k < Levels; k++) begin
        tie = tie | (mirror == $signed(MirrorWidth'(mag_q[k])));
      end
      tie = tie & (y_abs > yhat_abs);
    end

    assign decision[l] = tie ? y_t'(eq_y_i[l]) : y_t'(eq_yhat_i[l]);
  end

  // ===========================================================================
  // Stage 1: products
  // ===========================================================================

  // z_k = y_k * yhat_k-1 - y_k-1 * yhat_k, which is positive when the
  // instants are early. Lane 0 pairs with the last lane of the previous word.
  y_t                last_y_q;
  y_t                last_yhat_q;
  prod_t [Lanes-1:0] prod_a_q;
  prod_t [Lanes-1:0] prod_b_q;
  logic              s1_use_q;

  always_ff @(posedge clk_i) begin
    if (eq_valid_i) begin
      last_y_q    <= y_t'(eq_y_i[Lanes-1]);
      last_yhat_q <= decision[Lanes-1];
    end
  end

  always_ff @(posedge clk_i) begin
    prod_a_q[0] <= y_t'(eq_y_i[0]) * last_yhat_q;
    prod_b_q[0] <= last_y_q * decision[0];
    for (int k = 1; k < Lanes; k++) begin
      prod_a_q[k] <= y_t'(eq_y_i[k]) * decision[k-1];
      prod_b_q[k] <= y_t'(eq_y_i[k-1]) * decision[k];
    end
  end

  // ===========================================================================
  // Stage 2: lane pairs
  // ===========================================================================

  pair_t [Pairs-1:0] pair_q;
  prod_t [Lanes-1:0] kept_a;
  prod_t [Lanes-1:0] kept_b;
  logic              s2_use_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_keep
    assign kept_a[l] = lane_mask_q[l] ? '0 : prod_a_q[l];
    assign kept_b[l] = lane_mask_q[l] ? '0 : prod_b_q[l];
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Pairs; p++) begin
      pair_q[p] <= pair_t'(kept_a[2*p]) - pair_t'(kept_b[2*p])
                 + pair_t'(kept_a[2*p+1]) - pair_t'(kept_b[2*p+1]);
    end
  end

  // ===========================================================================
  // Stage 3: word sum
  // ===========================================================================

  // The scaled sum carries the mantissa of the loop normalization as
  // (4 + frac) times the word sum, two LSBs below it. Each pair enters as
  // two operands, 4p plus 0, p or 2p, or 8p minus p, so the stage sums P
  // operands in one carry-save tree with a single carry-propagate add. The
  // plain word sum, masked as well, is kept for the lock detector.
  typedef logic signed [ScaledWidth-1:0] scaled_t;

  logic signed [ErrWidth-1:0] word_sum;
  scaled_t [Pairs-1:0] high;
  scaled_t [Pairs-1:0] low;
  scaled_t scaled_sum;

  always_comb begin
    for (int p = 0; p < Pairs; p++) begin
      high[p] = frac_i == 2'd3 ? scaled_t'(pair_q[p]) <<< 3 : scaled_t'(pair_q[p]) <<< 2;
      unique case (frac_i)
        2'd0: low[p] = '0;
        2'd1: low[p] = scaled_t'(pair_q[p]);
        2'd2: low[p] = scaled_t'(pair_q[p]) <<< 1;
        default: low[p] = -scaled_t'(pair_q[p]);
      endcase
    end
  end

  always_comb begin
    word_sum   = '0;
    scaled_sum = '0;
    for (int p = 0; p < Pairs; p++) begin
      word_sum   = word_sum + ErrWidth'(pair_q[p]);
      scaled_sum = scaled_sum + high[p] + low[p];
    end
  end

  always_ff @(posedge clk_i) begin
    err_o    <= word_sum;
    scaled_o <= scaled_sum;
  end

  // ===========================================================================
  // Hang-up detector
  // ===========================================================================

  // On the 2T preamble a sampling phase more than about a quarter bit from
  // the bit centre decides (L, 0, -L, 0). Every pair of that sequence has
  // weight 0, so the masked word sum stays 0 and the loop never leaves such
  // a phase. A lane keeps the pattern when its decision is the negated one
  // two lanes back and is zero exactly when its neighbour is not. Near the
  // dead zone's lower edge the small samples lie close to the slicer
  // threshold, and each one decided as a level breaks up to three lanes, so
  // a word is hung with more than a quarter of its lanes. The vote takes the
  // sign of y on the zero decisions against the level before them, which
  // tells on which side of the bit centre the phase lies.
  y_t    [               1:0] hang_back_q;
  y_t    [         Lanes+1:0] level;
  logic  [         Lanes-1:0] lane_hung;
  logic  [LaneCountWidth-1:0] hung_lanes;
  logic                       word_hung;
  vote_t                      word_vote;

  assign level[1:0] = hang_back_q;
  for (genvar l = 0; l < Lanes; l++) begin : g_level
    assign level[l+2] = y_t'(eq_yhat_i[l]);
  end

  always_comb begin
    hung_lanes = '0;
    word_vote  = '0;
    for (int k = 2; k < Lanes + 2; k++) begin
      lane_hung[k-2] = level[k] == -level[k-2] && (level[k] == '0) != (level[k-1] == '0);
      hung_lanes = hung_lanes + LaneCountWidth'(lane_hung[k-2]);
      if (level[k] == '0) begin
        word_vote = word_vote + ((eq_y_i[k-2][YWidth-1] == level[k-1][YWidth-1]) ? vote_t'(1) : -vote_t'(1));
      end
    end
  end

  assign word_hung = hung_lanes >= LaneCountWidth'(HangLanes);

  always_ff @(posedge clk_i) begin
    if (eq_valid_i) begin
      hang_back_q <= level[Lanes+1:Lanes];
    end
  end

  // The span opens at the first word the loop takes after a zero jump and
  // counts every later word of the fragment, held words included. The move
  // is taken at the HangNeed-th hung word, with the votes of the hung words
  // so far. A span that closes short of it gives no move, because a move
  // past the preamble slips the bit index. One span runs per fragment.
  logic  [     SpanWidth-1:0] hang_span_q;
  logic  [     NeedWidth-1:0] hang_count_q;
  logic  [HangBlankWidth-1:0] hang_blank_q;
  vote_t                      hang_vote_q;
  logic                       hang_done_q;
  logic                       hang_word;
  logic                       hang_take;
  logic                       hang_fire;
  logic                       hang_end;
  vote_t                      hang_vote;

  assign hang_word = hang_en_i && !hang_done_q && (hang_span_q != '0 || use_o);
  assign hang_take = hang_word && use_o && word_hung;
  assign hang_vote = hang_vote_q + word_vote;
  assign hang_fire = hang_take && hang_count_q == NeedWidth'(HangNeed - 1);
  assign hang_end  = hang_word && hang_span_q == SpanWidth'(HangSpan - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hang_span_q  <= '0;
      hang_count_q <= '0;
      hang_blank_q <= '0;
      hang_vote_q  <= '0;
      hang_done_q  <= 1'b0;
      hang_o       <= 1'b0;
      hang_late_o  <= 1'b0;
    end else begin
      hang_o <= eq_valid_i && hang_fire && !eq_side_i.rise;
      if (eq_valid_i && hang_fire) hang_late_o <= hang_vote > 0;
      if (eq_valid_i) begin
        if (eq_side_i.rise) begin
          hang_span_q  <= '0;
          hang_count_q <= '0;
          hang_blank_q <= '0;
          hang_vote_q  <= '0;
          hang_done_q  <= 1'b0;
        end else begin
          if (hang_word) hang_span_q <= hang_span_q + 1'b1;
          if (hang_take) begin
            hang_count_q <= hang_count_q + 1'b1;
            hang_vote_q  <= hang_vote;
          end
          if (hang_fire || hang_end) hang_done_q <= 1'b1;
          if (hang_fire) begin
            hang_blank_q <= HangBlankWidth'(HangBlank);
          end else if (hang_blank_q != '0) begin
            hang_blank_q <= hang_blank_q - 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  // Words that the loop will take, for the pattern factor
  assign use_o = eq_valid_i && eq_side_i.rg && !eq_side_i.hold && eq_settled && hang_blank_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_use_q    <= 1'b0;
      s2_use_q    <= 1'b0;
      err_valid_o <= 1'b0;
      frag_rise_o <= 1'b0;
    end else begin
      s1_use_q    <= use_o;
      s2_use_q    <= s1_use_q;
      err_valid_o <= s2_use_q;
      frag_rise_o <= eq_valid_i && eq_side_i.rise;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The sideband obeys its own rules on the way back
  property p_rise_rg;
    @(posedge clk_i) disable iff (!rst_ni) eq_valid_i && eq_side_i.rise |-> eq_side_i.rg;
  endproperty
  a_rise_rg :
  assert property (p_rise_rg);

  // A word is never settled ahead of the first settled word
  property p_settle_order;
    @(posedge clk_i) disable iff (!rst_ni)
    out_valid_i && out_settled_i && settle_known_q && !out_rise_i |-> out_index_q >= settle_index_q;
  endproperty
  a_settle_order :
  assert property (p_settle_order);

  // With PD_MASK clear no lane is masked
  property p_mask_off;
    @(posedge clk_i) disable iff (!rst_ni) !$past(
        mask_en_i
    ) |-> silent_q == '0;
  endproperty
  a_mask_off :
  assert property (p_mask_off);

  // The scaled sum is the word sum times 4 + frac
  property p_scaled;
    @(posedge clk_i) disable iff (!rst_ni)
    err_valid_o |-> longint'(scaled_o) == longint'(err_o) * (4 + longint'($past(
        frac_i
    )));
  endproperty
  a_scaled :
  assert property (p_scaled);

  // The loop takes no word while the words interpolated before a move pass
  property p_hang_blank;
    @(posedge clk_i) disable iff (!rst_ni) hang_o |-> hang_blank_q == HangBlankWidth'(HangBlank);
  endproperty
  a_hang_blank :
  assert property (p_hang_blank);

  property p_hang_enable;
    @(posedge clk_i) disable iff (!rst_ni) hang_o |-> $past(
        hang_en_i
    );
  endproperty
  a_hang_enable :
  assert property (p_hang_enable);

  // No move after the last word of the span
  property p_hang_span;
    @(posedge clk_i) disable iff (!rst_ni) hang_o |-> $past(
        hang_span_q
    ) < SpanWidth'(HangSpan);
  endproperty
  a_hang_span :
  assert property (p_hang_span);

  property p_hang_once;
    @(posedge clk_i) disable iff (!rst_ni) hang_o |-> !$past(
        hang_done_q
    );
  endproperty
  a_hang_once :
  assert property (p_hang_once);
`endif

endmodule
