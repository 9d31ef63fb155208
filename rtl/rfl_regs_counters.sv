// =============================================================================
// rfl_regs_counters.sv : sector and event counters, clk domain
// =============================================================================

module rfl_regs_counters
  import rfl_pkg::*;
  import rfl_reg_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                clear_i,
    input  rfl_sector_stat_t                                    sector_stat_i,
    input  logic                                                sync_timeout_i,
    input  logic                                                ta_i,
    input  logic                                                discard_i,
    output logic             [CounterCount-1:0][CountWidth-1:0] counters_o
);

  logic [CounterCount-1:0]                 count_en;
  logic [CounterCount-1:0][CountWidth-1:0] count_q;

  always_comb begin
    count_en                 = '0;
    count_en[CntSectors]     = sector_stat_i.sent;
    count_en[CntOverflow]    = sector_stat_i.sent & sector_stat_i.overflow;
    count_en[CntTrunc]       = sector_stat_i.sent & sector_stat_i.trunc;
    count_en[CntSyncTimeout] = sync_timeout_i;
    count_en[CntTa]          = ta_i;
    count_en[CntDiscard]     = discard_i;
  end

  // Counters wrap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      for (int unsigned counter = 0; counter < CounterCount; counter++) begin
        if (count_en[counter]) begin
          count_q[counter] <= count_q[counter] + CountWidth'(1'b1);
        end
      end
    end
  end

  assign counters_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reset disables the properties, which is not a second reset path
  // verilator lint_off SYNCASYNCNET
  for (genvar counter = 0; counter < CounterCount; counter++) begin : gen_step_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
        clear_i
    ) |-> count_q[counter] == $past(
        count_q[counter]
    ) + CountWidth'($past(
        count_en[counter]
    )))
    else $error("counter moved by other than its enable");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sector_stat_i.overflow || sector_stat_i.trunc |-> sector_stat_i.sent)
  else $error("sector flags without a sent sector");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
