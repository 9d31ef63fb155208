// =============================================================================
// rfl_sequencer_gates.sv : rfl_sequencer shell around its netlist
// =============================================================================

module rfl_sequencer
  import rfl_pkg::*;
  import rfl_reg_pkg::DescLevelWidth;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  rd_gate_i,
    input  logic                                  enable_i,
    input  logic                                  abort_cmd_i,
    input  logic             [DescLevelWidth-1:0] abort_count_i,
    input  logic                                  preset_abort_i,
    input  logic                                  desc_rst_i,
    input  logic                                  desc_valid_i,
    input  logic             [DescLevelWidth-1:0] desc_count_i,
    input  rfl_desc_t                             desc_i,
    output logic                                  desc_pop_o,
    output logic                                  desc_flush_o,
    input  rfl_run_cfg_t                          cfg_regs_i,
    output rfl_run_cfg_t                          cfg_o,
    output rfl_seq_side_t                         side_o,
    output logic                                  frag_valid_o,
    output rfl_desc_t                             frag_o,
    input  logic                                  frag_pop_i,
    input  logic                                  frag_done_i,
    input  rfl_frag_status_e                      frag_status_i,
    output logic                                  abort_o,
    input  logic                                  rate_err_i,
    input  logic                                  read_end_i,
    input  logic                                  read_end_aborted_i,
    output rfl_event_t                            event_o,
    output logic             [ReadCountWidth-1:0] reads_finished_o,
    output logic                                  busy_o
);

  \rfl_sequencer$rfl_rdc.u_sequencer u_netlist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rd_gate_i         (rd_gate_i),
      .enable_i          (enable_i),
      .abort_cmd_i       (abort_cmd_i),
      .abort_count_i     (abort_count_i),
      .preset_abort_i    (preset_abort_i),
      .desc_rst_i        (desc_rst_i),
      .desc_valid_i      (desc_valid_i),
      .desc_count_i      (desc_count_i),
      .desc_i            (desc_i),
      .desc_pop_o        (desc_pop_o),
      .desc_flush_o      (desc_flush_o),
      .cfg_regs_i        (cfg_regs_i),
      .cfg_o             (cfg_o),
      .side_o            (side_o),
      .frag_valid_o      (frag_valid_o),
      .frag_o            (frag_o),
      .frag_pop_i        (frag_pop_i),
      .frag_done_i       (frag_done_i),
      .frag_status_i     (frag_status_i),
      .abort_o           (abort_o),
      .rate_err_i        (rate_err_i),
      .read_end_i        (read_end_i),
      .read_end_aborted_i(read_end_aborted_i),
      .event_o           (event_o),
      .reads_finished_o  (reads_finished_o),
      .busy_o            (busy_o)
  );

  initial begin
    assert (Cfg == RflCfgDefault)
    else $fatal(1, "the netlist is the default build only");
  end

endmodule
