// =============================================================================
// rfl_tb_eq_record.sv : equalizer words and timing instants to a file
// =============================================================================

module rfl_tb_eq_record #(
    parameter int unsigned Lanes = 8,
    parameter int unsigned Taps  = 12
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    valid_i,
    input logic [             Lanes-1:0][rfl_pkg::SampleWidth-1:0] data_i,
    input logic [rfl_pkg::TrimWidth-1:0]                           trim_i,
    input logic                                                    valid_o,
    input logic [             Lanes-1:0][     rfl_pkg::YWidth-1:0] y_o,
    input logic [  rfl_pkg::MaxTaps-1:0][   rfl_pkg::TapWidth-1:0] taps_o
);

  import rfl_tb_pkg::*;

  int                                                 fd;
  logic [rfl_pkg::MaxTaps-1:0][rfl_pkg::TapWidth-1:0] taps_q;

  initial begin
    string path;
    fd = 0;
    if ($value$plusargs("eq_record=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "eq record: cannot write %s", path);
    end
  end

  // Input words as x, output words as y, taps whenever they change
  always @(posedge clk_i) begin
    logic signed [rfl_pkg::TapWidth-1:0] tap;
    logic signed [rfl_pkg::SampleWidth-1:0] sample;
    logic signed [rfl_pkg::YWidth-1:0] y;
    if (fd != 0 && rst_ni === 1'b1) begin
      if (taps_o[Taps-1:0] !== taps_q[Taps-1:0]) begin
        $fwrite(fd, "t");
        for (int i = 0; i < int'(Taps); i++) begin
          tap = taps_o[i];
          $fwrite(fd, " %0d", tap);
        end
        $fwrite(fd, "\n");
      end
      taps_q = taps_o;
      if (valid_i === 1'b1) begin
        $fwrite(fd, "x %0d", $signed(trim_i));
        for (int lane = 0; lane < int'(Lanes); lane++) begin
          sample = data_i[lane];
          $fwrite(fd, " %0d", sample);
        end
        $fwrite(fd, "\n");
      end
      if (valid_o === 1'b1) begin
        $fwrite(fd, "y");
        for (int lane = 0; lane < int'(Lanes); lane++) begin
          y = y_o[lane];
          $fwrite(fd, " %0d", y);
        end
        $fwrite(fd, "\n");
      end
    end
  end

  // Instants of the timing probe, with a marker line where a fragment starts
  final begin
    if (fd != 0) begin
      foreach (rfl_tb_timing_log::position[n]) begin
        foreach (rfl_tb_timing_log::start[f]) begin
          if (rfl_tb_timing_log::start[f] == n) $fwrite(fd, "f %0d\n", f);
        end
        $fwrite(fd, "p %0.6f\n", rfl_tb_timing_log::position[n]);
      end
      $fclose(fd);
    end
  end

endmodule

bind rfl_equalizer rfl_tb_eq_record #(
    .Lanes(Cfg.lanes),
    .Taps (Cfg.fir_taps)
) u_eq_record (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .data_i (data_i),
    .trim_i (trim_used),
    .valid_o(valid_o),
    .y_o    (y_o),
    .taps_o (taps_o)
);
