// =============================================================================
// rfl_sp_ram_formal.sv : behavioural single-port RAM for small builds
// =============================================================================

// Stands in for rfl_sp_ram when the depth is below one macro. The tiled RAM
// selects 11 address bits for its macros and does not elaborate for a depth
// under 2,048 words, and a 2,048-word macro is far too large for a proof.
// verilog_lint: waive module-filename (replaces the RAM of the same name)
module rfl_sp_ram #(
    parameter int unsigned Width     = 96,
    parameter int unsigned Depth     = 5120,
    parameter int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];

  // Read data after a write is not defined by the macro, so it is left free
  // to catch any use of it
`ifdef FORMAL
  (* anyseq *) logic [Width-1:0] undefined_data;
`else
  logic [Width-1:0] undefined_data;
  assign undefined_data = 'x;
`endif

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
        rdata_o       <= undefined_data;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      address_in_range : assert (!ce_i || ({1'b0, addr_i} < (AddrWidth + 1)'(Depth)));
    end
  end

endmodule
