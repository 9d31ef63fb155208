// =============================================================================
// rfl_tb_port_sva.sv : APB4 and AXI4-Stream rules bound to the top
// =============================================================================

module rfl_tb_port_sva #(
    parameter int unsigned Lanes = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  pclk_i,
    input logic                  presetn_ni,
    input logic                  tvalid,
    input logic                  tready,
    input logic [Lanes-1:0][5:0] tdata,
    input logic                  tlast,
    input logic [      3:0]      tuser,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [     11:0]      paddr,
    input logic [     31:0]      pwdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq
);

  timeunit 1ps; timeprecision 1ps;

  // ===========================================================================
  // AXI4-Stream master
  // ===========================================================================

  function automatic logic llr_out_of_range(logic [Lanes-1:0][5:0] data);
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      if (data[lane] == 6'b100000) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Flops that start in reset from a random state see no reset edge and only
  // clear on the first clock edge, so the check starts one edge later.
  logic clk_seen = 1'b0;

  always @(posedge clk_i) clk_seen <= 1'b1;

  a_axis_idle_in_reset :
  assert property (@(posedge clk_i) clk_seen && !rst_ni |-> !tvalid)
  else $error("tvalid high in channel reset");

  a_axis_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> tvalid)
  else $error("tvalid dropped before tready");

  a_axis_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else $error("AXIS payload changed while stalled");

  a_axis_flags_on_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tlast |-> tuser[3:1] == 3'b000)
  else $error("sector flags set before tlast");

  a_axis_llr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid |-> !llr_out_of_range(tdata))
  else $error("LLR of -32 on the port");

  a_axis_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      tvalid
  ) && (!tvalid || !$isunknown(
      {tdata, tlast, tuser}
  )))
  else $error("unknown value on the AXIS port");

  // ===========================================================================
  // APB4 completer
  // ===========================================================================

  a_apb_ready :
  assert property (@(posedge pclk_i) disable iff (!presetn_ni) psel && penable |-> pready)
  else $error("pready low in an access phase");

  a_apb_response_known :
  assert property (@(posedge pclk_i) disable iff (!presetn_ni) psel && penable |-> !$isunknown(
      {pready, pslverr}
  ))
  else $error("unknown APB response");

  a_apb_irq_known :
  assert property (@(posedge pclk_i) disable iff (!presetn_ni) !$isunknown(irq))
  else $error("irq_o unknown");

  // Requester side, so a testbench fault is not taken for a design fault
  a_apb_setup_then_access :
  assert property (@(posedge pclk_i) disable iff (!presetn_ni) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_apb_request_stable :
  assert property (@(posedge pclk_i) disable iff (!presetn_ni) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("APB request changed between setup and access");

  // ===========================================================================
  // Cover
  // ===========================================================================

  c_axis_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready);
  c_axis_last_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tvalid && tlast && !tready);
  c_apb_error :
  cover property (@(posedge pclk_i) disable iff (!presetn_ni) psel && penable && pslverr);

endmodule
