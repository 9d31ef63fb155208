// =============================================================================
// rfl_cdc_fifo.sv : Gray-pointer asynchronous FIFO with combined reset and skip
// =============================================================================

module rfl_cdc_fifo #(
    parameter type         entry_t = logic,
    parameter int unsigned Depth   = 8
) (
    // Write side
    input  logic                     w_clk_i,
    input  logic                     w_rst_ni,
    input  logic                     w_push_i,
    input  entry_t                   w_data_i,
    output logic                     w_full_o,
    output logic   [$clog2(Depth):0] w_level_o,
    output logic   [$clog2(Depth):0] w_ptr_o,
    output logic                     w_rst_o,
    output logic                     w_peer_rst_o,
    // Read side
    input  logic                     r_clk_i,
    input  logic                     r_rst_ni,
    output logic                     r_valid_o,
    output entry_t                   r_data_o,
    input  logic                     r_pop_i,
    input  logic                     r_skip_i,
    input  logic   [$clog2(Depth):0] r_skip_ptr_i,
    input  logic                     r_flush_i,
    output logic                     r_drop_o,
    output entry_t                   r_drop_data_o,
    output logic   [$clog2(Depth):0] r_level_o,
    output logic   [$clog2(Depth):0] r_ptr_o,
    output logic                     r_rst_o,
    output logic                     r_peer_rst_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned PtrWidth = AddrWidth + 1;
  localparam int unsigned ResetStages = 2;
  localparam int unsigned PointerStages = ResetStages + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrWidth-1] = gray[PtrWidth-1];
    for (int bit_index = PtrWidth - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  entry_t                 mem_q        [Depth];
  ptr_t                   w_bin_q;
  ptr_t                   w_gray_q;
  ptr_t                   w_rgray_sync;
  logic                   w_push;
  logic   [AddrWidth-1:0] w_addr;
  ptr_t                   r_bin_q;
  ptr_t                   r_free_q;
  ptr_t                   r_gray_q;
  ptr_t                   r_wgray_sync;
  ptr_t                   r_wbin;
  ptr_t                   r_arrived;
  ptr_t                   r_head;
  ptr_t                   r_level;
  logic                   r_moved;
  logic                   r_pop;
  logic                   r_release;
  logic   [AddrWidth-1:0] r_free_addr;

  // ===========================================================================
  // Combined reset
  // ===========================================================================

  // Each side raises a request flop with its own reset and holds it until the
  // other side has echoed it back. A side stays in the combined reset while
  // its own request, the peer request or the echo of its request is seen, so
  // a reset pulse shorter than the other clock period is never missed.

  logic                   w_req_q;
  logic                   w_seen;
  logic                   w_ack;
  logic                   w_crst;
  logic                   r_req_q;
  logic                   r_seen;
  logic                   r_ack;
  logic                   r_crst;

  rfl_sync #(
      .Width     (1),
      .Stages    (ResetStages),
      .ResetValue(1'b1)
  ) u_w_seen_sync (
      .clk_i (w_clk_i),
      .rst_ni(w_rst_ni),
      .d_i   (r_req_q),
      .q_o   (w_seen)
  );

  rfl_sync #(
      .Width     (1),
      .Stages    (ResetStages),
      .ResetValue(1'b0)
  ) u_w_ack_sync (
      .clk_i (w_clk_i),
      .rst_ni(w_rst_ni),
      .d_i   (r_seen),
      .q_o   (w_ack)
  );

  always_ff @(posedge w_clk_i or negedge w_rst_ni) begin
    if (!w_rst_ni) begin
      w_req_q <= 1'b1;
    end else if (w_ack) begin
      w_req_q <= 1'b0;
    end
  end

  assign w_crst = w_req_q | w_seen | w_ack;

  rfl_sync #(
      .Width     (1),
      .Stages    (ResetStages),
      .ResetValue(1'b1)
  ) u_r_seen_sync (
      .clk_i (r_clk_i),
      .rst_ni(r_rst_ni),
      .d_i   (w_req_q),
      .q_o   (r_seen)
  );

  rfl_sync #(
      .Width     (1),
      .Stages    (ResetStages),
      .ResetValue(1'b0)
  ) u_r_ack_sync (
      .clk_i (r_clk_i),
      .rst_ni(r_rst_ni),
      .d_i   (w_seen),
      .q_o   (r_ack)
  );

  always_ff @(posedge r_clk_i or negedge r_rst_ni) begin
    if (!r_rst_ni) begin
      r_req_q <= 1'b1;
    end else if (r_ack) begin
      r_req_q <= 1'b0;
    end
  end

  assign r_crst       = r_req_q | r_seen | r_ack;

  assign w_rst_o      = w_crst;
  assign w_peer_rst_o = w_seen;
  assign r_rst_o      = r_crst;
  assign r_peer_rst_o = r_seen;

  // ===========================================================================
  // Write side
  // ===========================================================================

  assign w_addr       = w_bin_q[AddrWidth-1:0];
  assign w_push       = w_push_i & ~w_full_o & ~w_crst;

  always_ff @(posedge w_clk_i or negedge w_rst_ni) begin
    if (!w_rst_ni) begin
      w_bin_q  <= '0;
      w_gray_q <= '0;
    end else if (w_crst) begin
      w_bin_q  <= '0;
      w_gray_q <= '0;
    end else if (w_push) begin
      w_bin_q  <= w_bin_q + ptr_t'(1);
      w_gray_q <= bin_to_gray(w_bin_q + ptr_t'(1));
    end
  end

  // Entries carry no reset, a pointer guards every read
  always_ff @(posedge w_clk_i) begin
    if (w_push) begin
      mem_q[w_addr] <= w_data_i;
    end
  end

  rfl_sync #(
      .Width (PtrWidth),
      .Stages(PointerStages)
  ) u_w_rptr_sync (
      .clk_i (w_clk_i),
      .rst_ni(w_rst_ni),
      .d_i   (r_gray_q),
      .q_o   (w_rgray_sync)
  );

  assign w_full_o  = w_gray_q == {~w_rgray_sync[PtrWidth-1-:2], w_rgray_sync[PtrWidth-3:0]};
  assign w_level_o = w_bin_q - gray_to_bin(w_rgray_sync);
  assign w_ptr_o   = w_bin_q;

  // ===========================================================================
  // Read side
  // ===========================================================================

  rfl_sync #(
      .Width (PtrWidth),
      .Stages(PointerStages)
  ) u_r_wptr_sync (
      .clk_i (r_clk_i),
      .rst_ni(r_rst_ni),
      .d_i   (w_gray_q),
      .q_o   (r_wgray_sync)
  );

  assign r_wbin    = gray_to_bin(r_wgray_sync);
  assign r_arrived = r_wbin - r_bin_q;

  // ===========================================================================
  // Skip
  // ===========================================================================

  // A skip removes every entry before r_skip_ptr_i at once. Entries that have
  // not arrived yet are removed as they arrive, and a pointer the head has
  // already passed removes nothing. A flush removes every entry that has
  // arrived. It goes at least as far as a skip in the same clock, and a skip
  // pointer beyond the arrived entries stays pending. The outputs show the
  // FIFO after the skip or flush.

  logic r_skip_wait_q;
  ptr_t r_skip_ptr_q;
  logic r_skip_on;
  ptr_t r_skip_to;
  ptr_t r_skip_dist;
  logic r_skip_behind;
  logic r_skip_reach;

  assign r_skip_on     = r_skip_i | r_skip_wait_q;
  assign r_skip_to     = r_skip_i ? r_skip_ptr_i : r_skip_ptr_q;
  assign r_skip_dist   = r_skip_to - r_bin_q;
  assign r_skip_behind = 32'(r_skip_dist) > Depth;
  assign r_skip_reach  = r_skip_dist <= r_arrived;

  always_comb begin
    r_head = r_bin_q;
    if (r_skip_on && !r_skip_behind) begin
      r_head = r_skip_reach ? r_skip_to : r_wbin;
    end
    if (r_flush_i) begin
      r_head = r_wbin;
    end
  end

  assign r_moved   = r_head != r_bin_q;

  assign r_level   = r_wbin - r_head;
  assign r_level_o = r_crst ? '0 : r_level;
  assign r_valid_o = (r_level != '0) & ~r_crst;
  assign r_data_o  = mem_q[r_head[AddrWidth-1:0]];
  assign r_ptr_o   = r_bin_q;

  // The consumer pops the head it saw in the previous clock. When a skip or
  // flush moves the head in the same clock, that pop removes the old head,
  // which is then left out of the skipped entries.
  assign r_pop     = r_pop_i & r_valid_o & ~r_moved;

  logic [Depth-1:0] r_skip_mask;

  always_comb begin
    logic [AddrWidth-1:0] offset;
    ptr_t                 span;
    span = r_head - r_bin_q;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      offset = AddrWidth'(slot) - r_bin_q[AddrWidth-1:0];
      r_skip_mask[slot] = r_moved && (ptr_t'(offset) >= ptr_t'(r_pop_i)) && (ptr_t'(offset) < span);
    end
  end

  always_ff @(posedge r_clk_i or negedge r_rst_ni) begin
    if (!r_rst_ni) begin
      r_bin_q       <= '0;
      r_skip_wait_q <= 1'b0;
      r_skip_ptr_q  <= '0;
    end else if (r_crst) begin
      r_bin_q       <= '0;
      r_skip_wait_q <= 1'b0;
      r_skip_ptr_q  <= '0;
    end else begin
      r_bin_q       <= r_head + ptr_t'(r_pop);
      r_skip_wait_q <= r_skip_on && !r_skip_behind && !r_skip_reach;
      if (r_skip_i) begin
        r_skip_ptr_q <= r_skip_ptr_i;
      end
    end
  end

  // ===========================================================================
  // Release toward the write side
  // ===========================================================================

  // The crossing pointer follows the head one entry per clock, so it changes
  // one Gray bit at a time after a skip. Skipped entries stay untouched until
  // it passes them and leave through the drop port as it does.

  logic [Depth-1:0] r_skipped_q;

  assign r_release     = (r_free_q != r_bin_q) | r_pop;
  assign r_free_addr   = r_free_q[AddrWidth-1:0];
  assign r_drop_o      = r_release & r_skipped_q[r_free_addr] & ~r_crst;
  assign r_drop_data_o = mem_q[r_free_addr];

  always_ff @(posedge r_clk_i or negedge r_rst_ni) begin
    if (!r_rst_ni) begin
      r_free_q    <= '0;
      r_gray_q    <= '0;
      r_skipped_q <= '0;
    end else if (r_crst) begin
      r_free_q    <= '0;
      r_gray_q    <= '0;
      r_skipped_q <= '0;
    end else begin
      if (r_release) begin
        r_free_q <= r_free_q + ptr_t'(1);
        r_gray_q <= bin_to_gray(r_free_q + ptr_t'(1));
      end
      r_skipped_q <= (r_skipped_q & ~(Depth'(r_release) << r_free_addr)) | r_skip_mask;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reset disables the properties, which is not a second reset path
  // verilator lint_off SYNCASYNCNET
  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : gen_depth_check
    $error("rfl_cdc_fifo depth must be a power of two of at least 2");
  end

  assert property (@(posedge w_clk_i) disable iff (!w_rst_ni) w_push_i |-> !w_full_o && !w_crst)
  else $error("push while full or in combined reset");

  assert property (@(posedge r_clk_i) disable iff (!r_rst_ni)
                   r_pop_i |-> r_arrived != '0 && 32'(r_arrived) <= Depth && !r_crst)
  else $error("pop while empty or in combined reset");

  // A side in its combined reset may still see the other side's old pointer
  assert property (@(posedge w_clk_i) disable iff (!w_rst_ni) !w_crst |-> 32'(w_level_o) <= Depth)
  else $error("write side level above depth");

  assert property (@(posedge w_clk_i) disable iff (!w_rst_ni) $onehot0(
      w_gray_q ^ $past(w_gray_q)
  ) || w_gray_q == '0)
  else $error("write Gray pointer moved by more than one bit");

  assert property (@(posedge r_clk_i) disable iff (!r_rst_ni) $onehot0(
      r_gray_q ^ $past(r_gray_q)
  ) || r_gray_q == '0)
  else $error("read Gray pointer moved by more than one bit");

  // A peer pointer seen stepping back would show as a level above the depth
  assert property (@(posedge r_clk_i) disable iff (!r_rst_ni)
                   !r_crst |-> 32'(ptr_t'(r_wbin - r_free_q)) <= Depth)
  else $error("write pointer seen out of range on the read side");

  assert property (@(posedge r_clk_i) disable iff (!r_rst_ni)
                   !r_crst |-> 32'(ptr_t'(r_bin_q - r_free_q)) <= 32'(ptr_t'(r_wbin - r_free_q)))
  else $error("head outside the entries released and arrived");

  assert property (@(posedge r_clk_i) disable iff (!r_rst_ni)
                   !r_crst |-> (r_skipped_q & r_skip_mask) == '0)
  else $error("entry skipped twice");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
