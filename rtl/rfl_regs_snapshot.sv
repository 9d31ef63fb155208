// =============================================================================
// rfl_regs_snapshot.sv : free-running status snapshot from clk to pclk
// =============================================================================

module rfl_regs_snapshot
  import rfl_pkg::*;
  import rfl_reg_pkg::*;
(
    // clk side
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          crst_i,
    input  rfl_snapshot_t live_i,
    input  rfl_event_t    event_i,
    // pclk side
    input  logic          pclk_i,
    input  logic          prst_ni,
    input  logic          pcrst_i,
    output rfl_snapshot_t snapshot_o,
    output logic          update_o
);

  // ===========================================================================
  // clk side
  // ===========================================================================

  logic          req_q;
  logic          ack_sync;
  logic          inflight_q;
  logic          capture;
  rfl_event_t    pending_q;
  rfl_snapshot_t capture_q;
  logic          ack_q;

  rfl_sync #(
      .Width (1),
      .Stages(2)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  assign capture = (ack_sync == req_q) & ~crst_i;

  // Events stay pending until a snapshot carries them. A snapshot cut off by
  // the combined reset hands its events back, since pclk may not have taken it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q      <= 1'b0;
      inflight_q <= 1'b0;
      pending_q  <= '0;
    end else if (crst_i) begin
      req_q      <= 1'b0;
      inflight_q <= 1'b0;
      pending_q  <= pending_q | event_i | (inflight_q ? capture_q.events : rfl_event_t'('0));
    end else if (capture) begin
      req_q      <= ~req_q;
      inflight_q <= 1'b1;
      pending_q  <= '0;
    end else begin
      pending_q <= pending_q | event_i;
    end
  end

  // Data only, held while the request is in flight
  always_ff @(posedge clk_i) begin
    if (capture) begin
      capture_q        <= live_i;
      capture_q.events <= pending_q | event_i;
    end
  end

  // ===========================================================================
  // pclk side
  // ===========================================================================

  logic          req_sync;
  logic          take;
  rfl_snapshot_t snapshot_q;
  logic          update_q;

  rfl_sync #(
      .Width (1),
      .Stages(2)
  ) u_req_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (req_q),
      .q_o   (req_sync)
  );

  assign take = (req_sync != ack_q) & ~pcrst_i;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      ack_q      <= 1'b0;
      update_q   <= 1'b0;
      snapshot_q <= '0;
    end else if (pcrst_i) begin
      ack_q      <= 1'b0;
      update_q   <= 1'b0;
      snapshot_q <= '0;
    end else begin
      update_q <= take;
      if (take) begin
        ack_q      <= req_sync;
        snapshot_q <= capture_q;
      end
    end
  end

  assign snapshot_o = snapshot_q;
  assign update_o   = update_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reset disables the properties, which is not a second reset path
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_q != ack_sync && !crst_i |=> $stable(
      capture_q
  ))
  else $error("snapshot changed while in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) capture |=> req_q != $past(req_q))
  else $error("capture without a request toggle");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) update_o |-> !$past(pcrst_i))
  else $error("snapshot taken in the combined reset");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
