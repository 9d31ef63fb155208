// =============================================================================
// rfl_ob_data.sv : output-buffer beat FIFO over single-port RAM
// =============================================================================

module rfl_ob_data
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                                 clk_i,
    // Reset also disables the concurrent assertions
    // verilator lint_off SYNCASYNCNET
    input  logic                                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                 push_i,
    input  logic [                       Cfg.lanes*LlrWidth-1:0] push_data_i,
    input  logic                                                 pop_i,
    output logic                                                 avail_o,
    output logic [                       Cfg.lanes*LlrWidth-1:0] pop_data_o,
    output logic [$clog2(2*Cfg.sector_bits_max/Cfg.lanes+1)-1:0] level_o
);

  localparam int unsigned BeatWidth = Cfg.lanes * LlrWidth;
  localparam int unsigned WordWidth = 2 * BeatWidth;
  localparam int unsigned WordDepth = Cfg.sector_bits_max / Cfg.lanes;
  localparam int unsigned WordAddrWidth = $clog2(WordDepth);
  localparam int unsigned WordCountWidth = $clog2(WordDepth + 1);
  localparam int unsigned LevelWidth = $clog2(2 * WordDepth + 1);
  localparam int unsigned PrefetchDepth = 6;
  localparam int unsigned PrefetchIdxWidth = $clog2(PrefetchDepth);
  localparam int unsigned PrefetchCntWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned RoomWidth = PrefetchCntWidth + 2;

  // Input, hold and prefetch registers
  logic                                       in_valid_q;
  logic [       BeatWidth-1:0]                in_data_q;
  logic                                       hold_valid_q;
  logic [       BeatWidth-1:0]                hold_data_q;
  logic [   PrefetchDepth-1:0][BeatWidth-1:0] prefetch_data_q;
  logic [PrefetchIdxWidth-1:0]                prefetch_head_q;
  logic [PrefetchIdxWidth-1:0]                prefetch_tail_q;
  logic [PrefetchCntWidth-1:0]                prefetch_count_q;

  // RAM word FIFO
  logic [   WordAddrWidth-1:0]                ram_wr_ptr_q;
  logic [   WordAddrWidth-1:0]                ram_rd_ptr_q;
  logic [  WordCountWidth-1:0]                ram_words_q;
  logic                                       ram_inflight_q;
  logic [       WordWidth-1:0]                ram_rdata;

  logic                                       ram_idle;
  logic                                       bypass_ready;
  logic                                       prefetch_pop;
  logic                                       bypass;
  logic                                       hold_to_prefetch;
  logic                                       in_to_prefetch;
  logic                                       ram_write;
  logic                                       ram_read;
  logic                                       hold_load;
  logic [                 1:0]                push_count;
  logic [       BeatWidth-1:0]                push_first;
  logic [       BeatWidth-1:0]                push_second;
  logic [PrefetchIdxWidth-1:0]                tail_plus_one;

  function automatic logic [PrefetchIdxWidth-1:0] prefetch_next(logic [PrefetchIdxWidth-1:0] index);
    return (index == PrefetchIdxWidth'(PrefetchDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [WordAddrWidth-1:0] word_next(logic [WordAddrWidth-1:0] address);
    return (address == WordAddrWidth'(WordDepth - 1)) ? '0 : address + 1'b1;
  endfunction

  // ===========================================================================
  // Routing
  // ===========================================================================

  // Order from oldest: prefetch, RAM read in flight, RAM words, hold, input
  assign ram_idle = (ram_words_q == '0) && !ram_inflight_q;
  assign bypass_ready = in_valid_q && ram_idle && !hold_valid_q && (prefetch_count_q == '0);

  assign avail_o = (prefetch_count_q != '0) || bypass_ready;
  assign pop_data_o = (prefetch_count_q != '0) ? prefetch_data_q[prefetch_head_q] : in_data_q;
  assign prefetch_pop = pop_i && (prefetch_count_q != '0);
  assign bypass = pop_i && (prefetch_count_q == '0);

  // Room checks ignore this clock's pop to keep tready off these paths
  assign hold_to_prefetch = hold_valid_q && ram_idle &&
      (prefetch_count_q < PrefetchCntWidth'(PrefetchDepth));
  assign in_to_prefetch = in_valid_q && !bypass && ram_idle &&
      (!hold_valid_q || hold_to_prefetch) &&
      ((RoomWidth'(prefetch_count_q) + RoomWidth'(hold_to_prefetch)) < RoomWidth'(PrefetchDepth));
  assign ram_write = in_valid_q && hold_valid_q && !hold_to_prefetch;
  assign hold_load = in_valid_q && !bypass && !in_to_prefetch && !ram_write;

  // Writes win the port. A read needs room for both of its beats on return.
  assign ram_read = !ram_write && (ram_words_q != '0) &&
      ((RoomWidth'(prefetch_count_q) + (RoomWidth'(ram_inflight_q) << 1) + RoomWidth'(2)) <=
       RoomWidth'(PrefetchDepth));

  always_comb begin
    push_count  = '0;
    push_first  = in_data_q;
    push_second = in_data_q;
    if (ram_inflight_q) begin
      push_count  = 2'd2;
      push_first  = ram_rdata[BeatWidth-1:0];
      push_second = ram_rdata[WordWidth-1:BeatWidth];
    end else if (hold_to_prefetch) begin
      push_count = in_to_prefetch ? 2'd2 : 2'd1;
      push_first = hold_data_q;
    end else if (in_to_prefetch) begin
      push_count = 2'd1;
    end
  end

  assign tail_plus_one = prefetch_next(prefetch_tail_q);

  // ===========================================================================
  // Control state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q       <= 1'b0;
      hold_valid_q     <= 1'b0;
      prefetch_head_q  <= '0;
      prefetch_tail_q  <= '0;
      prefetch_count_q <= '0;
      ram_wr_ptr_q     <= '0;
      ram_rd_ptr_q     <= '0;
      ram_words_q      <= '0;
      ram_inflight_q   <= 1'b0;
    end else begin
      in_valid_q     <= push_i;
      hold_valid_q   <= hold_load || (hold_valid_q && !hold_to_prefetch && !ram_write);
      ram_inflight_q <= ram_read;

      if (prefetch_pop) begin
        prefetch_head_q <= prefetch_next(prefetch_head_q);
      end
      if (push_count == 2'd1) begin
        prefetch_tail_q <= tail_plus_one;
      end else if (push_count == 2'd2) begin
        prefetch_tail_q <= prefetch_next(tail_plus_one);
      end
      prefetch_count_q <= prefetch_count_q - PrefetchCntWidth'(prefetch_pop) +
          PrefetchCntWidth'(push_count);

      if (ram_write) begin
        ram_wr_ptr_q <= word_next(ram_wr_ptr_q);
      end
      if (ram_read) begin
        ram_rd_ptr_q <= word_next(ram_rd_ptr_q);
      end
      ram_words_q <= ram_words_q + WordCountWidth'(ram_write) - WordCountWidth'(ram_read);
    end
  end

  // ===========================================================================
  // Data registers
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    in_data_q <= push_data_i;
    if (hold_load) begin
      hold_data_q <= in_data_q;
    end
    for (int unsigned i = 0; i < PrefetchDepth; i++) begin
      if ((push_count != '0) && (PrefetchIdxWidth'(i) == prefetch_tail_q)) begin
        prefetch_data_q[i] <= push_first;
      end
      if ((push_count == 2'd2) && (PrefetchIdxWidth'(i) == tail_plus_one)) begin
        prefetch_data_q[i] <= push_second;
      end
    end
  end

  // ===========================================================================
  // RAM
  // ===========================================================================

  rfl_sp_ram #(
      .Width(WordWidth),
      .Depth(WordDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ce_i   (ram_write || ram_read),
      .we_i   (ram_write),
      .addr_i (ram_write ? ram_wr_ptr_q : ram_rd_ptr_q),
      .wdata_i({in_data_q, hold_data_q}),
      .rdata_o(ram_rdata)
  );

  assign level_o = LevelWidth'(prefetch_count_q) + (LevelWidth'(ram_inflight_q) << 1) +
      (LevelWidth'(ram_words_q) << 1) + LevelWidth'(hold_valid_q) + LevelWidth'(in_valid_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  pop_needs_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || avail_o);

  prefetch_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_count_q <= PrefetchCntWidth'(PrefetchDepth));

  prefetch_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ({1'b0, prefetch_count_q} + {1'b0, PrefetchCntWidth'(push_count)}) <=
      (PrefetchCntWidth + 1)'(PrefetchDepth) + (PrefetchCntWidth + 1)'(prefetch_pop));

  ram_words_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_words_q <= WordCountWidth'(WordDepth));

  ram_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ram_write || (ram_words_q != WordCountWidth'(WordDepth)));

  return_has_priority :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ram_inflight_q || (!hold_to_prefetch && !in_to_prefetch));

  bypass_only_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bypass || bypass_ready);
`endif

endmodule
