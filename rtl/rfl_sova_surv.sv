// =============================================================================
// rfl_sova_surv.sv : survivor paths and two-step reliability update
// =============================================================================

module rfl_sova_surv
  import rfl_pkg::*;
  import rfl_sova_pkg::*;
#(
    parameter  rfl_cfg_t    Cfg            = RflCfgDefault,
    localparam int unsigned DelayAddrWidth = $clog2(Cfg.sova_depth - 1)
) (
    input  logic                      clk_i,
    input  pm_t  [        States-1:0] pm_i,
    input  logic [        States-1:0] dec_i,
    input  rel_t [        States-1:0] delta_i,
    input  logic [DelayAddrWidth-1:0] delay_waddr_i,
    input  logic [DelayAddrWidth-1:0] delay_raddr_i,
    input  logic [    ScaleWidth-1:0] llr_scale_i,
    output llr_t                      llr_o
);

  localparam int unsigned Depth = Cfg.sova_depth;
  localparam int unsigned Update = Depth / 2;
  localparam int unsigned PathBits = Depth - 2;
  localparam int unsigned Path2Bits = Update - 1;
  localparam int unsigned DelayDepth = 2 ** DelayAddrWidth;
  localparam int unsigned DelayWidth = States * (RelWidth + 1);
  localparam int unsigned Candidates = 4;

  typedef struct packed {
    logic [StateWidth-1:0] state;
    pm_t                   pm;
  } candidate_t;

  // The right candidate wins only when its metric is strictly smaller modulo
  // the metric range
  function automatic candidate_t pick(candidate_t left, candidate_t right);
    pm_t diff;
    diff = right.pm - left.pm;
    return diff[PmWidth-1] ? right : left;
  endfunction

  // ===========================================================================
  // Register exchange over the survivor depth
  // ===========================================================================

  logic [States-1:0][PathBits-1:0] path_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < States; s++) begin
      path_q[s] <= {path_q[{s[2:0], dec_i[s]}][PathBits-2:0], dec_i[s]};
    end
  end

  // ===========================================================================
  // Best state, two levels per stage
  // ===========================================================================

  candidate_t [Candidates-1:0] candidate_q;
  logic       [StateWidth-1:0] best_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < Candidates; g++) begin
      candidate_t first;
      candidate_t second;
      first = pick(
        '{state: StateWidth'(4 * g), pm: pm_i[4*g]},
        '{state: StateWidth'(4 * g + 1), pm: pm_i[4*g+1]}
      );
      second = pick(
        '{state: StateWidth'(4 * g + 2), pm: pm_i[4*g+2]},
        '{state: StateWidth'(4 * g + 3), pm: pm_i[4*g+3]}
      );
      candidate_q[g] <= pick(first, second);
    end
    best_q <= pick(
        pick(candidate_q[0], candidate_q[1]), pick(candidate_q[2], candidate_q[3])
    ).state;
  end

  // ===========================================================================
  // Maximum-likelihood state and bit at the survivor depth
  // ===========================================================================

  logic [  PathBits-1:0] best_path;
  logic [StateWidth-1:0] ml_state_q;
  logic                  ml_bit_q;

  assign best_path = path_q[best_q];

  always_ff @(posedge clk_i) begin
    ml_state_q <= {best_path[Depth-7], best_path[Depth-6], best_path[Depth-5], best_path[Depth-4]};
    ml_bit_q   <= best_path[Depth-3];
  end

  // ===========================================================================
  // Decisions and metric differences, delayed to the update
  // ===========================================================================

  logic [DelayWidth-1:0] delay_wdata;
  logic [DelayWidth-1:0] delay_rdata;
  logic [    States-1:0] delayed_dec;
  rel_t [    States-1:0] delayed_delta;

  assign delay_wdata                  = {dec_i, delta_i};
  assign {delayed_dec, delayed_delta} = delay_rdata;

  // The read address trails the write address from any state, so the RAM
  // check also runs in reset
  rfl_rf_ram #(
      .Depth(DelayDepth),
      .Width(DelayWidth)
  ) u_delay_ram (
      .clk_i  (clk_i),
      .rst_ni (1'b1),
      .we_i   (1'b1),
      .waddr_i(delay_waddr_i),
      .wdata_i(delay_wdata),
      .re_i   (1'b1),
      .raddr_i(delay_raddr_i),
      .rdata_o(delay_rdata)
  );

  // ===========================================================================
  // Competitor paths, register exchange over the update depth
  // ===========================================================================

  logic [   States-1:0][Path2Bits-1:0] path2_q;
  logic [Path2Bits-1:0]                differs;

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < States; s++) begin
      path2_q[s] <= {path2_q[{s[2:0], delayed_dec[s]}][Path2Bits-2:0], delayed_dec[s]};
    end
  end

  // The two paths into the ML state differ in their oldest state bit and
  // come from the pair of states {s[2:0], 0} and {s[2:0], 1}
  assign differs = path2_q[{ml_state_q[2:0], 1'b0}] ^ path2_q[{ml_state_q[2:0], 1'b1}];

  // ===========================================================================
  // Reliability update along the ML path
  // ===========================================================================

  rel_t [Update-1:0] rel_q;
  logic [Update-1:0] hard_q;
  rel_t              delta_ml;

  assign delta_ml = delayed_delta[ml_state_q];

  always_ff @(posedge clk_i) begin
    rel_q[0]  <= delta_ml;
    hard_q[0] <= ml_bit_q;
    for (int unsigned n = 1; n < Update; n++) begin
      rel_q[n]  <= (differs[n-1] && delta_ml < rel_q[n-1]) ? delta_ml : rel_q[n-1];
      hard_q[n] <= hard_q[n-1];
    end
  end

  // ===========================================================================
  // LLR
  // ===========================================================================

  localparam int unsigned ScaledWidth = ScaleWidth + RelWidth;

  logic [ScaledWidth-1:0] scaled;
  logic [ScaledWidth-3:0] magnitude;
  llr_t                   llr_magnitude;

  // LLR_SCALE is unsigned 2.2, and the product is rounded half up. The
  // rounding constant rides in the multiplier's adder tree.
  assign scaled    = ScaledWidth'(llr_scale_i) * ScaledWidth'(rel_q[Update-1]) + ScaledWidth'(2);
  assign magnitude = (ScaledWidth - 2)'(scaled >> 2);

  always_comb begin
    if (magnitude > (ScaledWidth - 2)'(LlrMax)) begin
      llr_magnitude = llr_t'(LlrMax);
    end else if (magnitude == '0) begin
      llr_magnitude = llr_t'(1);
    end else begin
      llr_magnitude = llr_t'(magnitude);
    end
  end

  assign llr_o = hard_q[Update-1] ? -llr_magnitude : llr_magnitude;

endmodule
