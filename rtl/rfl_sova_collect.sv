// =============================================================================
// rfl_sova_collect.sv : LLR collector in block order
// =============================================================================

module rfl_sova_collect
  import rfl_pkg::*;
  import rfl_sova_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned Engines = sova_engines(
        Lanes, sova_window(Cfg.sova_warmup, Cfg.sova_block, Cfg.sova_depth), Cfg.sova_block
    )
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic [TickWidth-1:0]                    tick_i,
    input  logic [  Engines-1:0]                    write_i,
    input  logic [  Engines-1:0][CollAddrWidth-1:0] write_addr_i,
    input  llr_t [  Engines-1:0][        Lanes-1:0] write_data_i,
    output logic                                    read_o,
    output llr_t [    Lanes-1:0]                    read_data_o,
    output logic                                    primed_o
);

  localparam int unsigned Window = sova_window(Cfg.sova_warmup, Cfg.sova_block, Cfg.sova_depth);
  localparam int unsigned ReadDelay = sova_read_delay(Lanes, Window, Cfg.sova_block);
  localparam int unsigned BootWidth = $clog2(ReadDelay + 2);

  // ===========================================================================
  // Write port, one engine per cycle
  // ===========================================================================

  typedef llr_t [Lanes-1:0] word_t;

  logic                      write;
  logic [ CollAddrWidth-1:0] write_addr;
  logic [Lanes*LlrWidth-1:0] write_data;
  logic [Lanes*LlrWidth-1:0] read_data;

  always_comb begin
    write      = 1'b0;
    write_addr = '0;
    write_data = '0;
    for (int unsigned e = 0; e < Engines; e++) begin
      write |= write_i[e];
      write_addr |= write_i[e] ? write_addr_i[e] : '0;
      write_data |= write_i[e] ? write_data_i[e] : '0;
    end
  end

  // ===========================================================================
  // Read schedule, a fixed delay behind the input words
  // ===========================================================================

  logic [    BootWidth-1:0] boot_q;
  logic [CollAddrWidth-1:0] read_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q <= '0;
    end else if (boot_q != BootWidth'(ReadDelay + 1)) begin
      boot_q <= boot_q + 1'b1;
    end
  end

  assign read_o    = boot_q >= BootWidth'(ReadDelay);
  assign read_addr = CollAddrWidth'(tick_i - TickWidth'(ReadDelay));
  assign primed_o = boot_q == BootWidth'(ReadDelay + 1);

  rfl_rf_ram #(
      .Depth(CollDepth),
      .Width(Lanes * LlrWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_addr),
      .wdata_i(write_data),
      .re_i   (read_o),
      .raddr_i(read_addr),
      .rdata_o(read_data)
  );

  assign read_data_o = word_t'(read_data);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.sova_block - Cfg.sova_block / Lanes + 1 < CollDepth)
    else $fatal(1, "collector RAM too shallow for the blocks in flight");
  end

  // Each word is written exactly once before its read
  logic [CollDepth-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (read_o) begin
        written_q[read_addr] <= 1'b0;
      end
      if (write) begin
        written_q[write_addr] <= 1'b1;
      end
    end
  end

  a_written_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(read_o && !written_q[read_addr]) && !(write && written_q[write_addr]))
  else $error("collector word overwritten before its read or read before its write");

  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_i))
  else $error("two engines write the collector in one cycle");
`endif

endmodule
