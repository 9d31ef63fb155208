// =============================================================================
// rfl_seq_inflight.sv : in-flight fragment queue toward the framer
// =============================================================================

module rfl_seq_inflight
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault,
    localparam int unsigned FirstCountWidth = unsigned'($clog2(Cfg.inflight_depth + 1))
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            push_i,
    input  rfl_desc_t                       desc_i,
    input  logic                            kill_i,
    input  logic                            stale_i,
    input  logic                            pop_i,
    output logic                            valid_o,
    output rfl_desc_t                       desc_o,
    output logic                            head_fresh_o,
    output logic                            full_o,
    output logic                            live_o,
    output logic      [FirstCountWidth-1:0] live_firsts_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Depth = Cfg.inflight_depth;
  localparam int unsigned PointerWidth = (Depth > 1) ? unsigned'($clog2(Depth)) : 1;
  localparam int unsigned LevelWidth = unsigned'($clog2(Depth + 1));

  // ===========================================================================
  // Storage
  // ===========================================================================

  rfl_desc_t [       Depth-1:0] entry_q;
  logic      [       Depth-1:0] used_q;
  logic      [       Depth-1:0] live_q;
  logic      [       Depth-1:0] fresh_q;

  logic      [PointerWidth-1:0] write_ptr_q;
  logic      [PointerWidth-1:0] read_ptr_q;
  logic      [  LevelWidth-1:0] level_q;

  logic                         do_push;
  logic                         do_pop;

  assign full_o  = (level_q == LevelWidth'(Depth));
  assign valid_o = (level_q != '0);
  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && valid_o;

  function automatic logic [PointerWidth-1:0] next_pointer(logic [PointerWidth-1:0] pointer);
    return (pointer == PointerWidth'(Depth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= next_pointer(write_ptr_q);
      end
      if (do_pop) begin
        read_ptr_q <= next_pointer(read_ptr_q);
      end
      level_q <= level_q + LevelWidth'(do_push) - LevelWidth'(do_pop);
    end
  end

  // Kill and stale marks apply to the entries held before this cycle's push,
  // so a fragment accepted in the clock of an abort stays live.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      used_q  <= '0;
      live_q  <= '0;
      fresh_q <= '0;
    end else begin
      if (kill_i) begin
        live_q <= '0;
      end
      if (stale_i) begin
        fresh_q <= '0;
      end
      if (do_pop) begin
        used_q[read_ptr_q] <= 1'b0;
      end
      if (do_push) begin
        entry_q[write_ptr_q] <= desc_i;
        used_q[write_ptr_q]  <= 1'b1;
        live_q[write_ptr_q]  <= 1'b1;
        fresh_q[write_ptr_q] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Head view
  // ===========================================================================

  // A killed head reads as all zero, so a zero fragment length marks it.
  logic head_live;

  assign head_live    = valid_o && live_q[read_ptr_q] && !kill_i;
  assign desc_o       = head_live ? entry_q[read_ptr_q] : '0;
  assign head_fresh_o = fresh_q[read_ptr_q];

  // ===========================================================================
  // Live entries and their first fragments
  // ===========================================================================

  always_comb begin
    live_o        = 1'b0;
    live_firsts_o = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (used_q[i] && live_q[i]) begin
        live_o = 1'b1;
        if (entry_q[i].first && fresh_q[i]) begin
          live_firsts_o = live_firsts_o + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the disable clauses below only, never by logic.

  property p_no_push_full;
    @(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o;
  endproperty
  assert property (p_no_push_full);

  property p_no_pop_empty;
    @(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o;
  endproperty
  assert property (p_no_pop_empty);

  property p_push_survives_kill;
    @(posedge clk_i) disable iff (!rst_ni) push_i && kill_i |=> live_o;
  endproperty
  assert property (p_push_survives_kill);

  property p_level_matches_used;
    @(posedge clk_i) disable iff (!rst_ni) $countones(
        used_q
    ) == int'(unsigned'(level_q));
  endproperty
  assert property (p_level_matches_used);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
