// =============================================================================
// rfl_framer_gates.sv : rfl_framer shell around its netlist
// =============================================================================

module rfl_framer
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              valid_i,
    input  logic             [   Cfg.lanes-1:0][LlrWidth-1:0] llr_i,
    input  rfl_side_t                                         side_i,
    input  rfl_run_cfg_t                                      cfg_i,
    input  logic                                              frag_valid_i,
    input  rfl_desc_t                                         frag_i,
    output logic                                              frag_pop_o,
    input  logic                                              abort_i,
    output logic                                              frag_done_o,
    output rfl_frag_status_e                                  frag_status_o,
    output logic                                              sync_found_o,
    output logic             [SyncErrWidth-1:0]               sync_errs_o,
    output logic                                              ob_valid_o,
    output rfl_ob_ctl_t                                       ob_ctl_o,
    output logic             [   Cfg.lanes-1:0][LlrWidth-1:0] ob_data_o
);

  // Enumerated outputs leave the netlist as plain vectors
  logic [$bits(frag_status_o)-1:0] frag_status;

  assign frag_status_o = rfl_frag_status_e'(frag_status);

  \rfl_framer$rfl_rdc.u_framer u_netlist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .llr_i        (llr_i),
      .side_i       (side_i),
      .cfg_i        (cfg_i),
      .frag_valid_i (frag_valid_i),
      .frag_i       (frag_i),
      .frag_pop_o   (frag_pop_o),
      .abort_i      (abort_i),
      .frag_done_o  (frag_done_o),
      .frag_status_o(frag_status),
      .sync_found_o (sync_found_o),
      .sync_errs_o  (sync_errs_o),
      .ob_valid_o   (ob_valid_o),
      .ob_ctl_o     (ob_ctl_o),
      .ob_data_o    (ob_data_o)
  );

  initial begin
    assert (Cfg == RflCfgDefault)
    else $fatal(1, "the netlist is the default build only");
  end

endmodule
