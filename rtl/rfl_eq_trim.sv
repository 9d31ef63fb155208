// =============================================================================
// rfl_eq_trim.sv : equalizer DC trim loop
// =============================================================================

module rfl_eq_trim
  import rfl_pkg::*;
#(
    parameter int unsigned Lanes = 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  read_start_i,
    input  logic                                  out_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the read and asperity bits of the sideband are read here.
    input  rfl_side_t                             out_side_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [    Lanes-1:0][YWidth-1:0] err_i,
    output logic      [TrimWidth-1:0]             trim_used_o,
    output logic      [TrimWidth-1:0]             trim_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned Latency  = 5;

  // trim in Q8.8 Y LSBs, kept with 8 more fraction bits
  localparam int unsigned TreeLanes      = 8;
  localparam int unsigned TrimExtraWidth = 8;
  localparam int unsigned TrimAccWidth   = TrimWidth + TrimExtraWidth;
  localparam int unsigned TrimSumWidth   = TrimAccWidth + 1;
  localparam int unsigned ErrHalfWidth   = YWidth + 2;
  localparam int unsigned ErrSumWidth    = YWidth + 3;
  localparam int unsigned TrimGainShift  = 4;
  localparam int unsigned TrimErrMean    = 4;
  localparam int unsigned TrimStepShift  = TrimFracWidth + TrimExtraWidth - LaneBits - TrimGainShift;

  localparam int unsigned          HoldWidth      = 3;
  localparam logic [HoldWidth-1:0] TrimHoldClocks = 3'd6;

  localparam int unsigned RestWidth = 8;

  localparam logic signed [TrimSumWidth-1:0] TrimMax    = TrimSumWidth'(2 ** (TrimAccWidth - 1) - 1);
  localparam logic signed [TrimSumWidth-1:0] TrimMin    = -TrimMax - TrimSumWidth'(1);
  localparam logic signed [ErrSumWidth-1:0]  TrimErrMax = ErrSumWidth'(TrimErrMean * Lanes);
  // verilog_format: on

  typedef logic signed [YWidth-1:0] y_t;
  typedef logic signed [TrimWidth-1:0] trim_t;
  typedef logic signed [ErrHalfWidth-1:0] err_half_t;

  // ===========================================================================
  // Trim of each word
  // ===========================================================================

  logic signed [TrimAccWidth-1:0] trim_acc_q;
  trim_t [Latency-2:0] trim_pipe_q;

  // The word that starts a read is filtered with a trim of zero already.
  assign trim_used_o = read_start_i ? '0 : trim_acc_q[TrimAccWidth-1-:TrimWidth];

  always_ff @(posedge clk_i) begin
    trim_pipe_q[0] <= trim_used_o;
    for (int unsigned s = 1; s < Latency - 1; s++) begin
      trim_pipe_q[s] <= trim_pipe_q[s-1];
    end
    trim_o <= $unsigned(trim_pipe_q[Latency-2]);
  end

  // ===========================================================================
  // Word error
  // ===========================================================================

  // The trim takes up the DC that the frontend's data loop has not yet followed. That loop
  // closes through the timing unit's delay line in about 33 clocks, this one in 8.
  y_t [TreeLanes-1:0] err_lane;
  err_half_t [1:0] err_half_q;
  logic [RestWidth-1:0] trim_rest_q;
  logic trim_adapt;
  logic trim_valid_s1_q;

  for (genvar l = 0; l < TreeLanes; l++) begin : g_err_lane
    if (l < Lanes) begin : g_used
      assign err_lane[l] = $signed(err_i[l]);
    end else begin : g_pad
      assign err_lane[l] = '0;
    end
  end

  assign trim_adapt = out_valid_i & out_side_i.rg & ~out_side_i.pre & ~out_side_i.hold
                    & (trim_rest_q == '0);

  // The trim rests for 255 words after a word with ta, so the frontend recovers on its own error
  // while the slicer still errs, as it does without the trim.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_rest_q <= '0;
    end else if (read_start_i) begin
      trim_rest_q <= '0;
    end else if (out_valid_i & out_side_i.ta) begin
      trim_rest_q <= '1;
    end else if (out_valid_i & (trim_rest_q != '0)) begin
      trim_rest_q <= trim_rest_q - RestWidth'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < 2; h++) begin
      err_half_q[h] <= (ErrHalfWidth'(err_lane[4*h]) + ErrHalfWidth'(err_lane[4*h+1]))
                     + (ErrHalfWidth'(err_lane[4*h+2]) + ErrHalfWidth'(err_lane[4*h+3]));
    end
  end

  // ===========================================================================
  // Step and accumulator
  // ===========================================================================

  logic signed [ErrSumWidth-1:0] err_sum;
  logic signed [ErrSumWidth-1:0] err_clamped;
  logic signed [TrimSumWidth-1:0] trim_step_q;
  logic signed [TrimSumWidth-1:0] trim_sum;
  logic trim_valid_s2_q;
  logic [HoldWidth-1:0] trim_hold_q;
  logic trim_update;

  assign err_sum = ErrSumWidth'(err_half_q[0]) + ErrSumWidth'(err_half_q[1]);

  // The word mean of e is limited to 4 Y LSB, for words that clip or carry part of an asperity
  // with a mean under the threshold and so have no hold.
  always_comb begin
    err_clamped = err_sum;
    if (err_sum > TrimErrMax) begin
      err_clamped = TrimErrMax;
    end else if (err_sum < -TrimErrMax) begin
      err_clamped = -TrimErrMax;
    end
  end

  always_ff @(posedge clk_i) begin
    trim_step_q <= TrimSumWidth'(err_clamped) <<< TrimStepShift;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_valid_s1_q <= 1'b0;
      trim_valid_s2_q <= 1'b0;
    end else begin
      trim_valid_s1_q <= trim_adapt & ~read_start_i;
      trim_valid_s2_q <= trim_valid_s1_q & ~read_start_i;
    end
  end

  // Words of the previous read still in the pipeline when a read starts are dropped.
  assign trim_sum    = TrimSumWidth'(trim_acc_q) + trim_step_q;
  assign trim_update = trim_valid_s2_q & (trim_hold_q == '0) & ~read_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_acc_q  <= '0;
      trim_hold_q <= '0;
    end else begin
      if (read_start_i) begin
        trim_acc_q <= '0;
      end else if (trim_update) begin
        if (trim_sum > TrimMax) begin
          trim_acc_q <= TrimAccWidth'(TrimMax);
        end else if (trim_sum < TrimMin) begin
          trim_acc_q <= TrimAccWidth'(TrimMin);
        end else begin
          trim_acc_q <= TrimAccWidth'(trim_sum);
        end
      end

      if (read_start_i) begin
        trim_hold_q <= TrimHoldClocks;
      end else if (trim_hold_q != '0) begin
        trim_hold_q <= trim_hold_q - 3'd1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic read_start_previous_q;
  logic trim_frozen_q;
  logic signed [TrimAccWidth-1:0] trim_previous_q;
  logic [1:0] held_q;

  always_ff @(posedge clk_i) begin
    read_start_previous_q <= read_start_i;
    trim_frozen_q         <= ~read_start_i & ~trim_update;
    trim_previous_q       <= trim_acc_q;
    held_q                <= {held_q[0], out_valid_i & out_side_i.hold};
  end

  // verilator lint_off SYNCASYNCNET
  a_trim_read_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_start_previous_q |-> trim_acc_q == '0);

  a_trim_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trim_frozen_q |-> trim_acc_q == trim_previous_q);

  a_no_held_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[1] |-> !trim_update);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
