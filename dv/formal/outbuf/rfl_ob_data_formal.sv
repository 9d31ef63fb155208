// =============================================================================
// rfl_ob_data_formal.sv : beat FIFO property wrapper and tracker
// =============================================================================

module rfl_ob_data_formal
  import rfl_pkg::*;
#(
    parameter int unsigned Lanes      = 4,
    parameter int unsigned SectorBits = 16,
    parameter int unsigned WaitMax    = 3
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           push_i,
    input logic [Lanes-1:0][LlrWidth-1:0] push_data_i,
    input logic                           pop_i,
    input logic                           pick_i
);

  localparam rfl_cfg_t Cfg = '{
      lanes: Lanes,
      fir_taps: RflCfgDefault.fir_taps,
      sova_depth: RflCfgDefault.sova_depth,
      sova_block: RflCfgDefault.sova_block,
      sova_warmup: RflCfgDefault.sova_warmup,
      sector_bits_max: SectorBits,
      desc_depth: RflCfgDefault.desc_depth,
      inflight_depth: RflCfgDefault.inflight_depth,
      sector_queue_depth: RflCfgDefault.sector_queue_depth,
      reads_waiting: RflCfgDefault.reads_waiting
  };

  localparam int unsigned BeatWidth = Lanes * LlrWidth;
  localparam int unsigned Capacity = 2 * SectorBits / Lanes;
  localparam int unsigned LevelWidth = $clog2(Capacity + 1);
  localparam int unsigned WaitWidth = $clog2(WaitMax + 1);

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                  avail;
  logic [ BeatWidth-1:0] pop_data;
  logic [LevelWidth-1:0] level;

  rfl_ob_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(push_data_i),
      .pop_i      (pop_i),
      .avail_o    (avail),
      .pop_data_o (pop_data),
      .level_o    (level)
  );

  // ===========================================================================
  // Tracker
  // ===========================================================================

  logic                  arm;
  logic                  armed_q;
  logic [ BeatWidth-1:0] data_q;
  logic [LevelWidth-1:0] ahead_q;
  logic                  hit;
  logic [ WaitWidth-1:0] wait_q;

  assign arm = push_i && pick_i && !armed_q;
  assign hit = armed_q && pop_i && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      ahead_q <= '0;
      wait_q  <= '0;
    end else begin
      if (arm) begin
        armed_q <= 1'b1;
        ahead_q <= level - LevelWidth'(pop_i);
      end else if (hit) begin
        armed_q <= 1'b0;
      end else if (armed_q && pop_i) begin
        ahead_q <= ahead_q - 1'b1;
      end

      if ((level != '0) && !avail) begin
        if (wait_q != WaitWidth'(WaitMax)) begin
          wait_q <= wait_q + 1'b1;
        end
      end else begin
        wait_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm) begin
      data_q <= push_data_i;
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================

`ifdef FORMAL
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    reset_first_cycle : assume (rst_ni == !first_cycle_q);
  end

  // Only the tracked beat carries data, as in the buffer wrapper
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      push_data_marked : assume (!push_i || arm || (push_data_i == '0));
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      push_below_capacity : assume (!push_i || (level != LevelWidth'(Capacity)));
      pop_when_available : assume (!pop_i || avail);
    end
  end

  // ===========================================================================
  // Location of the tracked beat
  // ===========================================================================

  // The tracked beat is found by counting from the oldest store: prefetch, RAM
  // read in flight, RAM words, hold register, input register
  localparam int unsigned PrefetchDepth = 6;
  localparam int unsigned WordDepth = SectorBits / Lanes;
  localparam int unsigned IndexWidth = LevelWidth + 1;

  logic [IndexWidth-1:0] position;
  logic [IndexWidth-1:0] prefetch_end;
  logic [IndexWidth-1:0] inflight_end;
  logic [IndexWidth-1:0] words_end;
  logic [IndexWidth-1:0] level_sum;
  logic [IndexWidth-1:0] prefetch_slot;
  logic [IndexWidth-1:0] prefetch_slot_end;
  logic [IndexWidth-1:0] prefetch_index;
  logic [IndexWidth-1:0] prefetch_tail;
  logic [IndexWidth-1:0] word_offset;
  logic [IndexWidth-1:0] word_slot;
  logic [IndexWidth-1:0] word_slot_end;
  logic [IndexWidth-1:0] word_index;
  logic [IndexWidth-1:0] word_tail;
  logic                  word_high;
  logic [ BeatWidth-1:0] located;

  function automatic logic [IndexWidth-1:0] wrap(logic [IndexWidth-1:0] index, int unsigned depth);
    return (index >= IndexWidth'(depth)) ? index - IndexWidth'(depth) : index;
  endfunction

  // Boundaries of each store
  assign position = IndexWidth'(ahead_q);
  assign prefetch_end = IndexWidth'(u_data.prefetch_count_q);
  assign inflight_end = prefetch_end + (IndexWidth'(u_data.ram_inflight_q) << 1);
  assign words_end = inflight_end + (IndexWidth'(u_data.ram_words_q) << 1);
  assign level_sum = words_end + IndexWidth'(u_data.hold_valid_q) + IndexWidth'(u_data.in_valid_q);

  // Slots in the prefetch FIFO and the RAM
  assign prefetch_slot = IndexWidth'(u_data.prefetch_head_q) + position;
  assign prefetch_slot_end = IndexWidth'(u_data.prefetch_head_q) +
      IndexWidth'(u_data.prefetch_count_q);
  assign prefetch_index = wrap(prefetch_slot, PrefetchDepth);
  assign prefetch_tail = wrap(prefetch_slot_end, PrefetchDepth);
  assign word_offset = (position - inflight_end) >> 1;
  assign word_slot = IndexWidth'(u_data.ram_rd_ptr_q) + word_offset;
  assign word_slot_end = IndexWidth'(u_data.ram_rd_ptr_q) + IndexWidth'(u_data.ram_words_q);
  assign word_index = wrap(word_slot, WordDepth);
  assign word_tail = wrap(word_slot_end, WordDepth);
  assign word_high = position[0] != inflight_end[0];

  always_comb begin
    if (position < prefetch_end) begin
      located = u_data.prefetch_data_q[prefetch_index];
    end else if (position < inflight_end) begin
      located = (position == prefetch_end) ? u_data.ram_rdata[BeatWidth-1:0] :
          u_data.ram_rdata[2*BeatWidth-1:BeatWidth];
    end else if (position < words_end) begin
      located = word_high ? u_data.u_ram.mem_q[word_index][2*BeatWidth-1:BeatWidth] :
          u_data.u_ram.mem_q[word_index][BeatWidth-1:0];
    end else if (u_data.hold_valid_q && (position == words_end)) begin
      located = u_data.hold_data_q;
    end else begin
      located = u_data.in_data_q;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      fifo_leaves_with_data : assert (!hit || (pop_data == data_q));
      fifo_no_early_empty : assert (!armed_q || (level > ahead_q));
      fifo_available : assert (wait_q != WaitWidth'(WaitMax));

      // Invariants that make the proof inductive
      fifo_tracked_located : assert (!armed_q || (located == data_q));
      fifo_head_in_range : assert (u_data.prefetch_head_q < PrefetchDepth);
      fifo_tail_in_range : assert (u_data.prefetch_tail_q < PrefetchDepth);
      fifo_tail_follows : assert (prefetch_tail == IndexWidth'(u_data.prefetch_tail_q));
      fifo_words_in_range : assert (u_data.ram_words_q <= WordDepth);
      fifo_write_follows : assert (word_tail == IndexWidth'(u_data.ram_wr_ptr_q));
      fifo_level_in_range : assert (level_sum <= IndexWidth'(Capacity));
      fifo_return_room : assert (!u_data.ram_inflight_q || (u_data.prefetch_count_q <= 3'd4));
    end
  end

`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Tracked beat
  fifo_leaves_with_data_sva :
  assert property (hit |-> (pop_data == data_q));

  fifo_no_early_empty_sva :
  assert property (armed_q |-> (level > ahead_q));

  fifo_available_sva :
  assert property (wait_q != WaitWidth'(WaitMax));
`endif

endmodule
