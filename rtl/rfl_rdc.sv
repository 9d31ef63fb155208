// =============================================================================
// rfl_rdc.sv : Riffle-RDC read-channel detector top level
// =============================================================================

module rfl_rdc
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg        = RflCfgDefault,
    parameter type      apb_req_t  = rfl_apb_req_t,
    parameter type      apb_rsp_t  = rfl_apb_rsp_t,
    parameter type      axis_req_t = rfl_axis_req_t,
    parameter type      axis_rsp_t = rfl_axis_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic      [Cfg.lanes-1:0][AdcWidth-1:0] adc_i,
    input  logic                                    rd_gate_i,
    output axis_req_t                               axis_req_o,
    input  axis_rsp_t                               axis_rsp_i,
    input  logic                                    pclk_i,
    input  logic                                    presetn_ni,
    input  apb_req_t                                apb_req_i,
    output apb_rsp_t                                apb_rsp_o,
    output logic                                    irq_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned DescCountWidth = rfl_reg_pkg::DescLevelWidth;

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic chan_rst_n;
  logic apb_rst_n;

  rfl_reset_sync u_chan_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(chan_rst_n)
  );

  rfl_reset_sync u_apb_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_ni),
      .rst_no(apb_rst_n)
  );

  // ===========================================================================
  // Registers and clock crossing
  // ===========================================================================

  logic                                                desc_valid;
  rfl_desc_t                                           desc;
  logic                                                desc_pop;
  logic                                                desc_flush;
  logic                                                desc_rst;
  logic                                                enable;
  logic                                                abort_cmd;
  logic             [DescCountWidth-1:0]               abort_count;
  logic             [DescCountWidth-1:0]               desc_count;
  logic                                                fir_reload;
  logic                                                preset_abort;
  rfl_run_cfg_t                                        cfg_regs;
  rfl_run_cfg_t                                        cfg;
  rfl_event_t                                          events;
  rfl_event_t                                          seq_events;
  rfl_sector_stat_t                                    sector_stat;
  logic                                                busy;
  logic                                                lock;
  logic             [  SyncErrWidth-1:0]               sync_errs;
  logic             [ReadCountWidth-1:0]               reads_finished;
  logic             [       MaxTaps-1:0][TapWidth-1:0] taps;

  rfl_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .pclk_i          (pclk_i),
      .prst_ni         (apb_rst_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .irq_o           (irq_o),
      .clk_i           (clk_i),
      .rst_ni          (chan_rst_n),
      .desc_valid_o    (desc_valid),
      .desc_o          (desc),
      .desc_pop_i      (desc_pop),
      .desc_flush_i    (desc_flush),
      .desc_rst_o      (desc_rst),
      .desc_count_o    (desc_count),
      .enable_o        (enable),
      .abort_cmd_o     (abort_cmd),
      .abort_count_o   (abort_count),
      .fir_reload_o    (fir_reload),
      .preset_abort_o  (preset_abort),
      .cfg_o           (cfg_regs),
      .event_i         (events),
      .sector_stat_i   (sector_stat),
      .busy_i          (busy),
      .lock_i          (lock),
      .sync_errs_i     (sync_errs),
      .reads_finished_i(reads_finished),
      .taps_i          (taps)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  rfl_seq_side_t    adc_side;
  logic             frag_valid;
  rfl_desc_t        frag;
  logic             frag_pop;
  logic             frag_done;
  rfl_frag_status_e frag_status;
  logic             framer_abort;
  logic             rate_err;
  logic             read_end;
  logic             read_end_aborted;

  rfl_sequencer #(
      .Cfg(Cfg)
  ) u_sequencer (
      .clk_i             (clk_i),
      .rst_ni            (chan_rst_n),
      .rd_gate_i         (rd_gate_i),
      .enable_i          (enable),
      .abort_cmd_i       (abort_cmd),
      .abort_count_i     (abort_count),
      .preset_abort_i    (preset_abort),
      .desc_rst_i        (desc_rst),
      .desc_valid_i      (desc_valid),
      .desc_count_i      (desc_count),
      .desc_i            (desc),
      .desc_pop_o        (desc_pop),
      .desc_flush_o      (desc_flush),
      .cfg_regs_i        (cfg_regs),
      .cfg_o             (cfg),
      .side_o            (adc_side),
      .frag_valid_o      (frag_valid),
      .frag_o            (frag),
      .frag_pop_i        (frag_pop),
      .frag_done_i       (frag_done),
      .frag_status_i     (frag_status),
      .abort_o           (framer_abort),
      .rate_err_i        (rate_err),
      .read_end_i        (read_end),
      .read_end_aborted_i(read_end_aborted),
      .event_o           (seq_events),
      .reads_finished_o  (reads_finished),
      .busy_o            (busy)
  );

  // ===========================================================================
  // Frontend
  // ===========================================================================

  logic                                       fe_valid;
  logic      [    Lanes-1:0][SampleWidth-1:0] fe_data;
  rfl_side_t                                  fe_side;
  logic                                       ta_event;

  logic                                       eq_valid;
  logic      [    Lanes-1:0][     YWidth-1:0] eq_y;
  logic      [    Lanes-1:0][     YWidth-1:0] eq_yhat;
  logic      [    Lanes-1:0][     YWidth-1:0] eq_err;
  logic      [TrimWidth-1:0]                  eq_trim;
  rfl_side_t                                  eq_side;

  rfl_frontend #(
      .Cfg(Cfg)
  ) u_frontend (
      .clk_i     (clk_i),
      .rst_ni    (chan_rst_n),
      .adc_i     (adc_i),
      .side_i    (adc_side),
      .cfg_i     (cfg),
      .eq_valid_i(eq_valid),
      .eq_err_i  (eq_err),
      .eq_yhat_i (eq_yhat),
      .eq_trim_i (eq_trim),
      .eq_side_i (eq_side),
      .valid_o   (fe_valid),
      .data_o    (fe_data),
      .side_o    (fe_side),
      .ta_event_o(ta_event)
  );

  // ===========================================================================
  // Timing recovery
  // ===========================================================================

  logic                                   tim_valid;
  logic      [Lanes-1:0][SampleWidth-1:0] tim_data;
  rfl_side_t                              tim_side;

  rfl_timing #(
      .Cfg(Cfg)
  ) u_timing (
      .clk_i     (clk_i),
      .rst_ni    (chan_rst_n),
      .valid_i   (fe_valid),
      .data_i    (fe_data),
      .side_i    (fe_side),
      .cfg_i     (cfg),
      .eq_valid_i(eq_valid),
      .eq_y_i    (eq_y),
      .eq_yhat_i (eq_yhat),
      .eq_side_i (eq_side),
      .taps_i    (taps),
      .valid_o   (tim_valid),
      .data_o    (tim_data),
      .side_o    (tim_side),
      .lock_o    (lock),
      .rate_err_o(rate_err)
  );

  // ===========================================================================
  // Equalizer
  // ===========================================================================

  rfl_equalizer #(
      .Cfg(Cfg)
  ) u_equalizer (
      .clk_i   (clk_i),
      .rst_ni  (chan_rst_n),
      .valid_i (tim_valid),
      .data_i  (tim_data),
      .side_i  (tim_side),
      .cfg_i   (cfg),
      .reload_i(fir_reload),
      .valid_o (eq_valid),
      .y_o     (eq_y),
      .yhat_o  (eq_yhat),
      .err_o   (eq_err),
      .trim_o  (eq_trim),
      .side_o  (eq_side),
      .taps_o  (taps)
  );

  // ===========================================================================
  // Detector
  // ===========================================================================

  logic                                sova_valid;
  logic      [Lanes-1:0][LlrWidth-1:0] sova_llr;
  rfl_side_t                           sova_side;

  rfl_sova #(
      .Cfg(Cfg)
  ) u_sova (
      .clk_i  (clk_i),
      .rst_ni (chan_rst_n),
      .valid_i(eq_valid),
      .y_i    (eq_y),
      .side_i (eq_side),
      .cfg_i  (cfg),
      .valid_o(sova_valid),
      .llr_o  (sova_llr),
      .side_o (sova_side)
  );

  // ===========================================================================
  // Framer
  // ===========================================================================

  logic                                  ob_valid;
  rfl_ob_ctl_t                           ob_ctl;
  logic        [Lanes-1:0][LlrWidth-1:0] ob_data;
  logic                                  sync_found;

  rfl_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk_i        (clk_i),
      .rst_ni       (chan_rst_n),
      .valid_i      (sova_valid),
      .llr_i        (sova_llr),
      .side_i       (sova_side),
      .cfg_i        (cfg),
      .frag_valid_i (frag_valid),
      .frag_i       (frag),
      .frag_pop_o   (frag_pop),
      .abort_i      (framer_abort),
      .frag_done_o  (frag_done),
      .frag_status_o(frag_status),
      .sync_found_o (sync_found),
      .sync_errs_o  (sync_errs),
      .ob_valid_o   (ob_valid),
      .ob_ctl_o     (ob_ctl),
      .ob_data_o    (ob_data)
  );

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  logic overflow_event;

  rfl_outbuf #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_outbuf (
      .clk_i             (clk_i),
      .rst_ni            (chan_rst_n),
      .ob_valid_i        (ob_valid),
      .ob_ctl_i          (ob_ctl),
      .ob_data_i         (ob_data),
      .axis_req_o        (axis_req_o),
      .axis_rsp_i        (axis_rsp_i),
      .read_end_o        (read_end),
      .read_end_aborted_o(read_end_aborted),
      .overflow_o        (overflow_event),
      .stat_o            (sector_stat)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    events          = seq_events;
    events.ta       = ta_event;
    events.overflow = overflow_event;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Lanes == 4 || Lanes == 8)
    else $fatal(1, "lanes must be 4 or 8");
    assert (Cfg.fir_taps >= 8 && Cfg.fir_taps <= MaxTaps)
    else $fatal(1, "fir_taps must be 8 to 16");
    assert (Cfg.sova_depth >= 16 && Cfg.sova_depth <= 64 && Cfg.sova_depth % 16 == 0)
    else $fatal(1, "sova_depth must be 16 to 64 in steps of 16");
    assert ($bits(axis_req_o.tdata) == Lanes * LlrWidth)
    else $fatal(1, "axis_req_t tdata must hold lanes x 6 bits");
  end

  assert property (@(posedge clk_i) disable iff (!chan_rst_n) sync_found |-> sync_errs <= cfg.sync_tol)
  else $error("sync mark accepted above the tolerance");
`endif

endmodule
