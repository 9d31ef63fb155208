// =============================================================================
// rfl_sova_acs.sv : sixteen-state add-compare-select with modulo metrics
// =============================================================================

module rfl_sova_acs
  import rfl_pkg::*;
  import rfl_sova_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      init_i,
    input  rel_shift_t                rel_shift_i,
    input  bm_t        [Branches-1:0] bm_i,
    output pm_t        [  States-1:0] pm_o,
    output logic       [  States-1:0] dec_o,
    output rel_t       [  States-1:0] delta_o
);

  // ===========================================================================
  // Add, compare, select
  // ===========================================================================

  pm_t  [States-1:0] pm_in;
  pm_t  [States-1:0] pm_next;
  logic [States-1:0] dec_next;
  pm_t  [States-1:0] distance_next;
  pm_t  [States-1:0] distance_q;

  always_comb begin
    for (int unsigned s = 0; s < States; s++) begin
      pm_in[s] = init_i ? '0 : pm_o[s];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < States; s++) begin
      pm_t metric0;
      pm_t metric1;
      pm_t diff;
      metric0          = pm_in[{s[2:0], 1'b0}] + pm_t'(bm_i[2*s]);
      metric1          = pm_in[{s[2:0], 1'b1}] + pm_t'(bm_i[2*s+1]);
      diff             = metric1 - metric0;
      dec_next[s]      = diff[PmWidth-1];
      pm_next[s]       = dec_next[s] ? metric1 : metric0;
      distance_next[s] = dec_next[s] ? -diff : diff;
    end
  end

  always_ff @(posedge clk_i) begin
    pm_o       <= pm_next;
    dec_o      <= dec_next;
    distance_q <= distance_next;
  end

  // ===========================================================================
  // Reliability
  // ===========================================================================

  // Shift and clamp the registered distance on its way to the delay RAM, to
  // keep them out of the metric loop.
  always_comb begin
    for (int unsigned s = 0; s < States; s++) begin
      pm_t shifted;
      shifted    = distance_q[s] >> rel_shift_i;
      delta_o[s] = (shifted > pm_t'(RelMax)) ? rel_t'(RelMax) : rel_t'(shifted);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Unwrapped shadow of the path metrics, restarted with the hardware
  localparam longint SpreadLimit = longint'(2 ** (PmWidth - 1)) - longint'(BmMax);

  longint shadow_q            [States];
  longint shadow_in           [States];
  longint shadow_next         [States];
  logic   shadow_valid_q;
  longint distance_shadow_q   [States];
  longint distance_shadow_next[States];
  logic   dec_matches;
  logic   pm_matches;
  logic   distance_matches;
  longint spread;

  always_comb begin
    longint low;
    longint high;
    dec_matches = 1'b1;
    pm_matches  = 1'b1;
    for (int unsigned s = 0; s < States; s++) begin
      shadow_in[s] = init_i ? 0 : shadow_q[s];
    end
    for (int unsigned s = 0; s < States; s++) begin
      longint metric0;
      longint metric1;
      metric0                 = shadow_in[{s[2:0], 1'b0}] + longint'(bm_i[2*s]);
      metric1                 = shadow_in[{s[2:0], 1'b1}] + longint'(bm_i[2*s+1]);
      shadow_next[s]          = dec_next[s] ? metric1 : metric0;
      distance_shadow_next[s] = (metric1 < metric0) ? metric0 - metric1 : metric1 - metric0;
      if (dec_next[s] != (metric1 < metric0)) begin
        dec_matches = 1'b0;
      end
    end
    distance_matches = 1'b1;
    for (int unsigned s = 0; s < States; s++) begin
      if (longint'(distance_q[s]) != distance_shadow_q[s]) begin
        distance_matches = 1'b0;
      end
    end
    low  = shadow_q[0];
    high = shadow_q[0];
    for (int unsigned s = 0; s < States; s++) begin
      low  = (shadow_q[s] < low) ? shadow_q[s] : low;
      high = (shadow_q[s] > high) ? shadow_q[s] : high;
      if (pm_o[s] != pm_t'(shadow_q[s])) begin
        pm_matches = 1'b0;
      end
    end
    spread = high - low;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= 1'b0;
    end else if (init_i) begin
      shadow_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_q          <= shadow_next;
    distance_shadow_q <= distance_shadow_next;
  end

  a_pm_spread :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_valid_q |-> spread < SpreadLimit)
  else $error("path-metric spread %0d reached the modulo limit", spread);

  a_pm_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_valid_q |-> pm_matches)
  else $error("path metrics differ from the unwrapped shadow");

  a_distance_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_valid_q |-> distance_matches)
  else $error("metric distance differs from the unwrapped difference");

  a_dec_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (shadow_valid_q || init_i) |-> dec_matches)
  else $error("modulo decision differs from the unwrapped decision");
`endif

endmodule
