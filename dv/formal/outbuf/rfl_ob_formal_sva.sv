// =============================================================================
// rfl_ob_formal_sva.sv : output-buffer properties as concurrent SVA
// =============================================================================

module rfl_ob_formal_sva
  import rfl_pkg::*;
#(
    parameter int unsigned Lanes          = 4,
    parameter int unsigned LenWidth       = 3,
    parameter int unsigned SectorCntWidth = 3,
    parameter int unsigned EndCntWidth    = 2,
    parameter int unsigned IdleWidth      = 2,
    parameter int unsigned IdleMax        = 2
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  tvalid,
    input logic                                  tready,
    input logic             [Lanes*LlrWidth-1:0] tdata,
    input logic                                  tlast,
    input logic             [    TuserWidth-1:0] tuser,
    input logic                                  read_end,
    input logic                                  read_end_aborted,
    input logic                                  overflow,
    input rfl_sector_stat_t                      stat,
    input logic                                  op_more,
    input logic                                  accept,
    input logic                                  refusing_q,
    input logic                                  refuse_first,
    input logic                                  open_q,
    input logic             [SectorCntWidth-1:0] outstanding_q,
    input logic             [      LenWidth-1:0] port_beat_q,
    input logic             [   EndCntWidth-1:0] ends_q,
    input logic             [     IdleWidth-1:0] idle_q,
    input logic                                  beat_arm,
    input logic                                  beat_passed,
    input logic                                  beat_hit,
    input logic                                  beat_in_sector,
    input logic                                  beat_accepted_q,
    input logic             [Lanes*LlrWidth-1:0] beat_data_q,
    input logic             [      LenWidth-1:0] beat_pos_q,
    input logic                                  sector_on_port,
    input logic                                  sector_last,
    input logic                                  sector_closed_q,
    input logic                                  sector_refused_q,
    input logic                                  sector_trunc_q,
    input logic                                  sector_ta_q,
    input logic             [      LenWidth-1:0] sector_len_q,
    input logic             [      LenWidth-1:0] sector_written_q,
    input logic                                  end_turn,
    input logic                                  end_due,
    input logic                                  end_closing_q,
    input logic                                  end_aborted_q,
    input logic             [   EndCntWidth-1:0] aborted_q,
    input logic             [   EndCntWidth-1:0] ends_held,
    input logic             [   EndCntWidth-1:0] aborted_held
);

  logic tlast_handshake;

  assign tlast_handshake = tvalid && tready && tlast;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ===========================================================================
  // Beats
  // ===========================================================================

  beat_leaves_with_data :
  assert property (beat_hit |-> (tdata == (beat_accepted_q ? beat_data_q : '0)));

  beat_leaves_once :
  assert property ((beat_in_sector && !beat_hit) |-> ((port_beat_q < beat_pos_q) && !tlast));

  beat_passed_refused :
  assert property ((beat_arm && beat_passed) |-> !accept);

  refusal_no_holes :
  assert property ((op_more && refusing_q) |-> !accept);

  overflow_pulse :
  assert property (refuse_first |=> overflow);

  overflow_once :
  assert property (!refuse_first |=> !overflow);

  // ===========================================================================
  // Sectors
  // ===========================================================================

  sector_within_length :
  assert property (sector_on_port |-> (port_beat_q < sector_len_q));

  sector_tlast_at_length :
  assert property (sector_on_port |-> (tlast == sector_last));

  sector_sos_first :
  assert property (sector_on_port |-> (tuser[TuserSos] == (port_beat_q == '0)));

  sector_flags_on_tlast :
  assert property ((sector_on_port && !tlast) |-> (tuser[TuserWidth-1:1] == '0));

  sector_tlast_after_close :
  assert property ((sector_on_port && tlast) |-> sector_closed_q);

  sector_overflow_flag :
  assert property ((sector_on_port && tlast) |-> (tuser[TuserOverflow] == sector_refused_q));

  sector_trunc_flag :
  assert property ((sector_on_port && tlast) |-> (tuser[TuserTrunc] == sector_trunc_q));

  sector_ta_flag :
  assert property ((sector_on_port && tlast) |-> (tuser[TuserTa] == sector_ta_q));

  sector_padded_zero :
  assert property ((sector_on_port && (port_beat_q >= sector_written_q)) |-> (tdata == '0));

  sector_opened_first :
  assert property (tvalid |-> (outstanding_q != '0));

  sector_open_stays :
  assert property ((tlast_handshake && open_q) |-> (outstanding_q > 1));

  sector_stat_sent :
  assert property (tlast_handshake |=> stat.sent);

  sector_stat_quiet :
  assert property (!tlast_handshake |=> !stat.sent);

  sector_stat_flags :
  assert property (tlast_handshake |=> ((stat.overflow == $past(
      tuser[TuserOverflow]
  )) && (stat.trunc == $past(
      tuser[TuserTrunc]
  ))));

  sector_stat_idle :
  assert property (!tlast_handshake |=> !(stat.overflow || stat.trunc));

  // ===========================================================================
  // AXI4-Stream
  // ===========================================================================

  axis_valid_held :
  assert property ((tvalid && !tready) |=> tvalid);

  axis_payload_stable :
  assert property ((tvalid && !tready) |=> $stable({tvalid, tdata, tlast, tuser}));

  axis_progress :
  assert property (idle_q != IdleWidth'(IdleMax));

  // ===========================================================================
  // Read ends
  // ===========================================================================

  end_report_when_due :
  assert property (end_due |-> read_end);

  end_report_not_early :
  assert property ((end_turn && read_end) |-> end_due);

  end_report_tlast :
  assert property ((end_turn && read_end && end_closing_q) |-> $past(tlast_handshake));

  end_report_aborted :
  assert property ((end_turn && read_end) |-> (read_end_aborted == end_aborted_q));

  end_none_lost :
  assert property (ends_held == ends_q);

  end_aborted_none_lost :
  assert property (aborted_held == aborted_q);

  end_drained :
  assert property (((outstanding_q == '0) && (ends_q != '0)) |-> read_end);

  end_aborted_with_end :
  assert property (read_end_aborted |-> read_end);

  end_report_pending :
  assert property (read_end |-> (ends_q != '0));

endmodule

bind rfl_ob_formal rfl_ob_formal_sva #(
    .Lanes         (Lanes),
    .LenWidth      (LenWidth),
    .SectorCntWidth(SectorCntWidth),
    .EndCntWidth   (EndCntWidth),
    .IdleWidth     (IdleWidth),
    .IdleMax       (IdleMax)
) u_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .tvalid          (axis_req.tvalid),
    .tready          (tready_i),
    .tdata           (axis_req.tdata),
    .tlast           (axis_req.tlast),
    .tuser           (axis_req.tuser),
    .read_end        (read_end),
    .read_end_aborted(read_end_aborted),
    .overflow        (overflow),
    .stat            (stat),
    .op_more         (op_more),
    .accept          (accept),
    .refusing_q      (refusing_q),
    .refuse_first    (refuse_first),
    .open_q          (open_q),
    .outstanding_q   (outstanding_q),
    .port_beat_q     (port_beat_q),
    .ends_q          (ends_q),
    .idle_q          (idle_q),
    .beat_arm        (beat_arm),
    .beat_passed     (beat_passed),
    .beat_hit        (beat_hit),
    .beat_in_sector  (beat_in_sector),
    .beat_accepted_q (beat_accepted_q),
    .beat_data_q     (beat_data_q),
    .beat_pos_q      (beat_pos_q),
    .sector_on_port  (sector_on_port),
    .sector_last     (sector_last),
    .sector_closed_q (sector_closed_q),
    .sector_refused_q(sector_refused_q),
    .sector_trunc_q  (sector_trunc_q),
    .sector_ta_q     (sector_ta_q),
    .sector_len_q    (sector_len_q),
    .sector_written_q(sector_written_q),
    .end_turn        (end_turn),
    .end_due         (end_due),
    .end_closing_q   (end_closing_q),
    .end_aborted_q   (end_aborted_q),
    .aborted_q       (aborted_q),
    .ends_held       (ends_held),
    .aborted_held    (aborted_held)
);
