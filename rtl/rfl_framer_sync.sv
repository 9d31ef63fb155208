// =============================================================================
// rfl_framer_sync.sv : sync-mark Hamming distance per lane
// =============================================================================

module rfl_framer_sync
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault,
    localparam int unsigned MarkWidth = 32
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,
    input  logic [Cfg.lanes-1:0]                   hard_i,
    input  logic [MarkWidth-1:0]                   pattern_i,
    input  logic [          5:0]                   length_i,
    output logic [Cfg.lanes-1:0][SyncErrWidth-1:0] distance_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned HistoryBits = MarkWidth - 1;
  localparam int unsigned StreamBits = HistoryBits + Lanes;

  localparam logic [SyncErrWidth-1:0] DistanceMax = '1;

  // ===========================================================================
  // Mark and length mask
  // ===========================================================================

  // Both follow the captured configuration one clock late, which is harmless
  // because it changes only at a rise of the read gate, long before the framer
  // searches with it.
  logic [MarkWidth-1:0] pattern_q;
  logic [MarkWidth-1:0] mask_q;
  logic [MarkWidth-1:0] mask_d;

  always_comb begin
    for (int unsigned k = 0; k < MarkWidth; k++) begin
      mask_d[k] = (k < length_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_q <= '0;
      mask_q    <= '0;
    end else begin
      pattern_q <= pattern_i;
      mask_q    <= mask_d;
    end
  end

  // ===========================================================================
  // Hard-decision history
  // ===========================================================================

  logic [HistoryBits-1:0] history_q;
  logic [ StreamBits-1:0] stream;

  assign stream = {hard_i, history_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (valid_i) begin
      history_q <= stream[StreamBits-1-:HistoryBits];
    end
  end

  // ===========================================================================
  // Distance, saturating at three
  // ===========================================================================

  function automatic logic [SyncErrWidth-1:0] add_saturate(logic [SyncErrWidth-1:0] a,
                                                           logic [SyncErrWidth-1:0] b);
    logic [SyncErrWidth:0] sum;
    sum = a + b;
    return sum[SyncErrWidth] ? DistanceMax : sum[SyncErrWidth-1:0];
  endfunction

  function automatic logic [SyncErrWidth-1:0] count_ones(logic [MarkWidth-1:0] bits);
    logic [MarkWidth/2-1:0][SyncErrWidth-1:0] level;
    for (int unsigned i = 0; i < MarkWidth / 2; i++) begin
      level[i] = {bits[2*i] & bits[2*i+1], bits[2*i] ^ bits[2*i+1]};
    end
    for (int unsigned width = MarkWidth / 4; width >= 1; width = width / 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        level[i] = add_saturate(level[2*i], level[2*i+1]);
      end
    end
    return level[0];
  endfunction

  // Window of lane j: bit k is k bits before lane j, and mark bit 0 is the last one sent
  logic [Lanes-1:0][MarkWidth-1:0]    mismatch;
  logic [Lanes-1:0][SyncErrWidth-1:0] distance_d;

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      for (int unsigned k = 0; k < MarkWidth; k++) begin
        mismatch[j][k] = (stream[HistoryBits+j-k] ^ pattern_q[k]) & mask_q[k];
      end
      distance_d[j] = count_ones(mismatch[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_o <= '1;
    end else if (valid_i) begin
      distance_o <= distance_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the disable clauses below only, never by logic.

  property p_mask_is_thermometer;
    @(posedge clk_i) disable iff (!rst_ni) (mask_q & (mask_q + 1'b1)) == '0;
  endproperty
  assert property (p_mask_is_thermometer);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
