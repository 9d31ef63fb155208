// =============================================================================
// tb_sova_ref.sv : file-driven SOVA testbench for model comparison
// =============================================================================

module tb_sova_ref
  import rfl_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned DEPTH = 32
);

  localparam rfl_cfg_t Cfg = rfl_cfg_make(LANES, 12, DEPTH);
  localparam int unsigned YBits = LANES * YWidth;
  localparam int unsigned LlrBits = LANES * LlrWidth;
  localparam int unsigned ResetLen = 8;
  localparam int unsigned DrainLen = 40;
  localparam time HalfPeriod = 1250ps;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                   clk;
  logic                                   rst_n;
  logic                                   valid_in;
  logic         [LANES-1:0][  YWidth-1:0] y_in;
  rfl_side_t                              side_in;
  rfl_run_cfg_t                           cfg;
  logic                                   valid_out;
  logic         [LANES-1:0][LlrWidth-1:0] llr_out;
  rfl_side_t                              side_out;

  rfl_sova #(
      .Cfg(Cfg)
  ) u_sova (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .y_i    (y_in),
      .side_i (side_in),
      .cfg_i  (cfg),
      .valid_o(valid_out),
      .llr_o  (llr_out),
      .side_o (side_out)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // ===========================================================================
  // Files
  // ===========================================================================

  string stim_path;
  string cfg_path;
  string log_path;
  int    stim_fd;
  int    cfg_fd;
  int    log_fd;

  function automatic void open_files();
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim= file");
    if (!$value$plusargs("cfg=%s", cfg_path)) $fatal(1, "no +cfg= file");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "no +log= file");
    stim_fd = $fopen(stim_path, "r");
    cfg_fd  = $fopen(cfg_path, "r");
    log_fd  = $fopen(log_path, "w");
    if (stim_fd == 0) $fatal(1, "cannot read %s", stim_path);
    if (cfg_fd == 0) $fatal(1, "cannot read %s", cfg_path);
    if (log_fd == 0) $fatal(1, "cannot write %s", log_path);
  endfunction

  // Fields the detector ignores are left random so that a dependence on them
  // shows up as a mismatch.
  function automatic void read_cfg();
    logic [$bits(rfl_run_cfg_t)-1:0] noise;
    int                              scale;
    int                              shift;
    int                              p1;
    int                              p2;
    int                              wshift;
    int                              wadd;
    int                              bias;
    int                              level;
    for (int unsigned n = 0; n < $bits(rfl_run_cfg_t); n++) noise[n] = 1'($urandom);
    cfg = rfl_run_cfg_t'(noise);

    if ($fscanf(cfg_fd, " %d %d", scale, shift) != 2)
      $fatal(1, "LLR_SCALE or REL_SHIFT missing in %s", cfg_path);
    cfg.llr_scale = 4'(scale);
    cfg.rel_shift = 3'(shift);
    for (int c = 0; c < PdnpClasses; c++) begin
      if ($fscanf(cfg_fd, " %d %d %d %d %d", p1, p2, wshift, wadd, bias) != 5)
        $fatal(1, "PDNP class %0d missing in %s", c, cfg_path);
      cfg.pdnp[c].p1     = 8'(p1);
      cfg.pdnp[c].p2     = 8'(p2);
      cfg.pdnp[c].wshift = 3'(wshift);
      cfg.pdnp[c].wadd   = 1'(wadd);
      cfg.pdnp[c].bias   = 8'(bias);
    end
    for (int t = 0; t < Branches; t++) begin
      if ($fscanf(cfg_fd, " %d", level) != 1) $fatal(1, "BRANCH_M[%0d] missing in %s", t, cfg_path);
      cfg.branch_m[t] = 8'(level);
    end
  endfunction

  // ===========================================================================
  // Stimulus and log
  // ===========================================================================

  // Inputs change and outputs are logged at the falling edge, so cycle n of
  // the log is the rising edge that follows.
  longint unsigned               cycle;
  int                            words_in;
  int                            words_out;
  logic                          stim_valid;
  logic            [        7:0] stim_side;
  logic            [  YBits-1:0] stim_y;
  logic            [LlrBits-1:0] llr_flat;

  initial begin
    open_files();
    read_cfg();

    rst_n     = 1'b0;
    valid_in  = 1'b0;
    y_in      = '0;
    side_in   = '0;
    cycle     = 0;
    words_in  = 0;
    words_out = 0;
    repeat (ResetLen) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      cycle++;
      log_output();
      if ($fscanf(stim_fd, " %h %h %h", stim_valid, stim_side, stim_y) != 3) break;
      valid_in = stim_valid;
      side_in  = rfl_side_t'(stim_side);
      y_in     = stim_y;
      if (stim_valid) begin
        $fdisplay(log_fd, "I %0d", cycle);
        words_in++;
      end
    end

    valid_in = 1'b0;
    y_in     = {LANES{8'h5a}};
    repeat (DrainLen) begin
      @(negedge clk);
      cycle++;
      log_output();
    end
    $fdisplay(log_fd, "E %0d %0d", words_in, words_out);
    $fclose(log_fd);
    $display("tb_sova_ref: %0d words in, %0d words out", words_in, words_out);
    $finish;
  end

  function automatic void log_output();
    if ($isunknown(valid_out)) $fdisplay(log_fd, "X %0d", cycle);
    if (valid_out !== 1'b1) return;
    llr_flat = llr_out;
    $fdisplay(log_fd, "O %0d %02h %h", cycle, side_out, llr_flat);
    words_out++;
  endfunction

endmodule
