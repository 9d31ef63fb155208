// =============================================================================
// rfl_tim_repack.sv : interpolant repacker into P-wide words
// =============================================================================

module rfl_tim_repack
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic      [  Cfg.lanes:0]                  in_valid_i,
    input  logic      [  Cfg.lanes:0][SampleWidth-1:0] in_data_i,
    input  rfl_side_t                                  in_side_i,
    input  logic                                       in_post_i,
    output logic                                       valid_o,
    output logic      [Cfg.lanes-1:0][SampleWidth-1:0] data_o,
    output rfl_side_t                                  side_o,
    output logic                                       settled_o,
    output logic                                       rate_err_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Outs = Lanes + 1;
  localparam int unsigned Hold = 2 * Lanes;
  localparam int unsigned Total = 3 * Lanes;
  localparam int unsigned FillWidth = $clog2(Hold + 1);
  localparam int unsigned NumWidth = $clog2(Total + Outs + 1);

  typedef struct packed {
    logic [SampleWidth-1:0] data;
    logic                   post;
    rfl_side_t              side;
  } entry_t;

  // ===========================================================================
  // Merge held and new interpolants
  // ===========================================================================

  entry_t [     Hold-1:0] hold_q;
  logic   [FillWidth-1:0] fill_q;
  logic                   flush;
  logic   [FillWidth-1:0] fill_used;
  entry_t [    Total-1:0] merged;
  logic   [ NumWidth-1:0] in_count;
  logic   [ NumWidth-1:0] total;
  logic                   emit;
  logic                   overflow;
  entry_t [     Hold-1:0] hold_next;
  logic   [FillWidth-1:0] fill_next;

  // A fragment starts with fewer than P held interpolants, as after reset.
  // P or more are left at a rise only by an overflow or a run at omega below
  // one, and the first word of P + 1 interpolants would then overflow again.
  // The newest whole words of them, all from words with rg low, are dropped
  // at the rise, so that every later interpolant keeps its lane.
  assign flush     = in_side_i.rise && fill_q >= FillWidth'(Lanes);
  assign fill_used = in_side_i.rise ? fill_q & FillWidth'(Lanes - 1) : fill_q;

  always_comb begin
    in_count = '0;
    for (int k = 0; k < Outs; k++) begin
      if (in_valid_i[k]) begin
        in_count = NumWidth'(k + 1);
      end
    end
    total    = NumWidth'(fill_used) + in_count;
    emit     = total >= NumWidth'(Lanes);
    overflow = total > NumWidth'(Total);

    for (int j = 0; j < Total; j++) begin
      merged[j] = '0;
      if (j < Hold && NumWidth'(j) < NumWidth'(fill_used)) begin
        merged[j] = hold_q[j%Hold];
      end else begin
        for (int k = 0; k < Outs; k++) begin
          if (NumWidth'(j) == NumWidth'(fill_used) + NumWidth'(k)) begin
            merged[j].data = in_data_i[k];
            merged[j].post = in_post_i;
            merged[j].side = in_side_i;
          end
        end
      end
    end

    for (int j = 0; j < Hold; j++) begin
      hold_next[j] = emit ? merged[j+Lanes] : merged[j];
    end
    if (overflow) begin
      fill_next = FillWidth'(Hold);
    end else if (emit) begin
      fill_next = FillWidth'(total - NumWidth'(Lanes));
    end else begin
      fill_next = FillWidth'(total);
    end
  end

  always_ff @(posedge clk_i) begin
    hold_q <= hold_next;
  end

  // ===========================================================================
  // Word out
  // ===========================================================================

  // The word takes the sideband of its first interpolant. rise is rebuilt
  // from rg so that a fragment start gives exactly one rise, whatever the
  // interpolant count of the input word that carried it. A flush counts as a
  // word with rg low, because the dropped words may never have led a word out.
  logic      all_post;
  logic      last_rg;
  logic      last_rg_q;
  logic      last_post_q;
  rfl_side_t side_out;

  assign last_rg = last_rg_q && !flush;

  always_comb begin
    side_out      = merged[0].side;
    side_out.rise = merged[0].side.rg && !last_rg;
    all_post      = 1'b1;
    for (int j = 0; j < Lanes; j++) begin
      all_post = all_post && merged[j].post;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      for (int j = 0; j < Lanes; j++) begin
        data_o[j] <= merged[j].data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= '0;
      valid_o     <= 1'b0;
      side_o      <= '0;
      settled_o   <= 1'b0;
      last_rg_q   <= 1'b0;
      last_post_q <= 1'b0;
    end else begin
      fill_q  <= fill_next;
      valid_o <= emit;
      if (emit) begin
        side_o      <= side_out;
        settled_o   <= all_post && last_post_q;
        last_rg_q   <= merged[0].side.rg;
        last_post_q <= all_post;
      end else if (flush) begin
        last_rg_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Rate error
  // ===========================================================================

  logic rate_sent_q;
  logic rate_pulse;

  assign rate_pulse = overflow && in_side_i.rg && (in_side_i.rise || !rate_sent_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_err_o  <= 1'b0;
      rate_sent_q <= 1'b0;
    end else begin
      rate_err_o  <= rate_pulse;
      rate_sent_q <= rate_pulse || (rate_sent_q && !in_side_i.rise);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Lanes == 2 ** $clog2(Lanes))
    else $error("rfl_tim_repack: lanes must be a power of two");
  end

  property p_fill_range;
    @(posedge clk_i) disable iff (!rst_ni) fill_q <= FillWidth'(Hold);
  endproperty
  a_fill_range :
  assert property (p_fill_range);

  property p_prefix;
    @(posedge clk_i) disable iff (!rst_ni) ((in_valid_i + 1'b1) & in_valid_i) == '0;
  endproperty
  a_prefix :
  assert property (p_prefix);

  // Every interpolant taken in is held, sent or dropped
  longint in_total_q;
  longint out_total_q;
  longint drop_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_total_q   <= 0;
      out_total_q  <= 0;
      drop_total_q <= 0;
    end else begin
      in_total_q <= in_total_q + longint'(in_count);
      out_total_q <= out_total_q + (emit ? longint'(Lanes) : 0);
      drop_total_q <= drop_total_q + longint'(fill_q) - longint'(fill_used)
                      + (overflow ? longint'(total) - longint'(Total) : 0);
    end
  end

  property p_no_loss;
    @(posedge clk_i) disable iff (!rst_ni)
    in_total_q == out_total_q + drop_total_q + longint'(fill_q);
  endproperty
  a_no_loss :
  assert property (p_no_loss);

  // Every fragment starts as one after reset, with at most P held after
  // its rise word
  property p_rise_fill;
    @(posedge clk_i) disable iff (!rst_ni) in_side_i.rise |=> fill_q <= FillWidth'(Lanes);
  endproperty
  a_rise_fill :
  assert property (p_rise_fill);

  property p_rate_once;
    @(posedge clk_i) disable iff (!rst_ni) rate_err_o |=> !rate_err_o;
  endproperty
  a_rate_once :
  assert property (p_rate_once);
`endif

endmodule
