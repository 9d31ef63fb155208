// =============================================================================
// rfl_tim_lock.sv : timing lock detector
// =============================================================================

module rfl_tim_lock #(
    parameter int unsigned ErrWidth = 21
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       err_valid_i,
    input  logic signed [ErrWidth-1:0] err_i,
    input  logic                       clear_i,
    input  logic        [         7:0] thresh_i,
    input  logic        [         7:0] count_i,
    output logic                       lock_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // The metric is |err| / 16, averaged with a weight of 1/8 per word and
  // kept with 3 fraction bits
  localparam int unsigned MetricShift = 4;
  localparam int unsigned AvgShift = 3;
  localparam int unsigned AvgWidth = 8 + AvgShift;
  localparam int MetricMax = 255;

  // ===========================================================================
  // Mean of |err|
  // ===========================================================================

  logic [AvgWidth-1:0] avg_q;
  logic [         7:0] metric;
  logic [AvgWidth-1:0] avg_next;
  logic                below;
  logic [         7:0] run_q;

  always_comb begin
    int magnitude;
    magnitude = int'(err_i);
    if (magnitude < 0) magnitude = -magnitude;
    magnitude = magnitude >>> MetricShift;
    metric    = 8'(magnitude > MetricMax ? MetricMax : magnitude);
    avg_next  = AvgWidth'(int'(avg_q) + int'(metric) - (int'(avg_q) >>> AvgShift));
    below     = (avg_next >> AvgShift) < AvgWidth'(thresh_i);
  end

  // ===========================================================================
  // Run of words below the threshold
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_q  <= '1;
      run_q  <= '0;
      lock_o <= 1'b0;
    end else if (clear_i) begin
      avg_q  <= '1;
      run_q  <= '0;
      lock_o <= 1'b0;
    end else if (err_valid_i) begin
      avg_q <= avg_next;
      if (!below) begin
        run_q  <= '0;
        lock_o <= 1'b0;
      end else begin
        if (run_q != 8'hFF) begin
          run_q <= run_q + 1'b1;
        end
        if (run_q >= count_i) begin
          lock_o <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_lock_run;
    @(posedge clk_i) disable iff (!rst_ni) lock_o |-> run_q > count_i || run_q == 8'hFF;
  endproperty
  a_lock_run :
  assert property (p_lock_run);
`endif

endmodule
