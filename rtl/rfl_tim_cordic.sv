// =============================================================================
// rfl_tim_cordic.sv : pipelined vectoring CORDIC for atan2
// =============================================================================

module rfl_tim_cordic #(
    parameter int unsigned InWidth  = 14,
    parameter int unsigned TagWidth = 4
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       valid_i,
    input  logic        [TagWidth-1:0] tag_i,
    input  logic signed [ InWidth-1:0] x_i,
    input  logic signed [ InWidth-1:0] y_i,
    output logic                       valid_o,
    output logic        [TagWidth-1:0] tag_o,
    output logic        [        15:0] angle_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Guard = 4;
  localparam int unsigned Width = InWidth + Guard + 2;
  localparam int unsigned Iterations = 11;
  localparam int unsigned Stages = 1 + (Iterations - 1) / 2;
  localparam int unsigned AngleWidth = 16;

  // atan(2^-i) in units of 2^-16 turn
  localparam logic [AngleWidth-1:0] AtanTable[Iterations] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10
  };

  localparam logic [AngleWidth-1:0] HalfTurn = 16'h8000;

  typedef logic signed [Width-1:0] value_t;
  typedef logic [AngleWidth-1:0] angle_t;

  typedef struct packed {
    value_t x;
    value_t y;
    angle_t z;
  } vector_t;

  // Rotate toward the x axis by atan(2^-i)
  function automatic vector_t rotate(vector_t v, int i);
    vector_t r;
    if (!v.y[Width-1]) begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.z = v.z + AtanTable[i];
    end else begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.z = v.z - AtanTable[i];
    end
    return r;
  endfunction

  // ===========================================================================
  // Stages
  // ===========================================================================

  // Stage 0 folds the left half plane and does iteration 0, every later stage
  // does two iterations
  vector_t [Stages-1:0]               vec_q;
  logic    [Stages-1:0]               valid_q;
  logic    [Stages-1:0][TagWidth-1:0] tag_q;
  vector_t                            folded;

  always_comb begin
    value_t x_ext;
    value_t y_ext;
    x_ext = value_t'(x_i) <<< Guard;
    y_ext = value_t'(y_i) <<< Guard;
    if (x_ext[Width-1]) begin
      folded.x = -x_ext;
      folded.y = -y_ext;
      folded.z = HalfTurn;
    end else begin
      folded.x = x_ext;
      folded.y = y_ext;
      folded.z = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    vec_q[0] <= rotate(folded, 0);
    tag_q[0] <= tag_i;
    for (int s = 1; s < Stages; s++) begin
      vec_q[s] <= rotate(rotate(vec_q[s-1], 2 * s - 1), 2 * s);
      tag_q[s] <= tag_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign tag_o   = tag_q[Stages-1];
  assign angle_o = vec_q[Stages-1].z;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Iterations % 2 == 1)
    else $error("rfl_tim_cordic: iteration count must be odd");
  end

  // The rotated x stays positive, so no stage overflows
  property p_x_positive;
    @(posedge clk_i) disable iff (!rst_ni) valid_q[Stages-1] |-> !vec_q[Stages-1].x[Width-1];
  endproperty
  a_x_positive :
  assert property (p_x_positive);
`endif

endmodule
