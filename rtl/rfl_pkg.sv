// =============================================================================
// rfl_pkg.sv : shared types and build configuration
// =============================================================================

package rfl_pkg;

  // ===========================================================================
  // Build configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned lanes;
    int unsigned fir_taps;
    int unsigned sova_depth;
    int unsigned sova_block;
    int unsigned sova_warmup;
    int unsigned sector_bits_max;
    int unsigned desc_depth;
    int unsigned inflight_depth;
    int unsigned sector_queue_depth;
    int unsigned reads_waiting;
  } rfl_cfg_t;

  // verilog_format: off
  localparam rfl_cfg_t RflCfgDefault = '{
    lanes:              8,
    fir_taps:           12,
    sova_depth:         32,
    sova_block:         128,
    sova_warmup:        16,
    sector_bits_max:    40960,
    desc_depth:         8,
    inflight_depth:     4,
    sector_queue_depth: 8,
    reads_waiting:      16
  };
  // verilog_format: on

  function automatic rfl_cfg_t rfl_cfg_make(int unsigned lanes, int unsigned fir_taps,
                                            int unsigned sova_depth);
    rfl_cfg_t cfg;
    cfg            = RflCfgDefault;
    cfg.lanes      = lanes;
    cfg.fir_taps   = fir_taps;
    cfg.sova_depth = sova_depth;
    return cfg;
  endfunction

  // Window W = warm-up + core + D + D/2
  // verilator lint_off UNUSEDSIGNAL
  // Only the SOVA fields of the configuration enter the window length
  function automatic int unsigned rfl_sova_window(rfl_cfg_t cfg);
    return cfg.sova_warmup + cfg.sova_block + cfg.sova_depth + cfg.sova_depth / 2;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic int unsigned rfl_sova_engines(rfl_cfg_t cfg);
    return (cfg.lanes * rfl_sova_window(cfg) + cfg.sova_block - 1) / cfg.sova_block;
  endfunction

  // ===========================================================================
  // Fixed widths
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned AdcWidth        = 6;
  localparam int unsigned SampleWidth     = 8;
  localparam int unsigned YWidth          = 8;
  localparam int unsigned TrimWidth       = 16;
  localparam int unsigned TrimFracWidth   = 8;
  localparam int unsigned TapWidth        = 10;
  localparam int unsigned LlrWidth        = 6;
  localparam int unsigned MaxTaps         = 16;
  localparam int unsigned FragBitsWidth   = 24;
  localparam int unsigned SectorBitsWidth = 16;
  localparam int unsigned OmegaWidth      = 26;
  localparam int unsigned BitCountWidth   = 16;
  localparam int unsigned GainWidth       = 12;
  localparam int unsigned TargetWidth     = 6;
  localparam int unsigned PdnpClasses     = 8;
  localparam int unsigned Branches        = 32;
  localparam int unsigned SnrLevels       = 4;
  localparam int unsigned SlopeEntries    = 64;
  localparam int unsigned CountWidth      = 32;
  localparam int unsigned ReadCountWidth  = 8;
  localparam int unsigned SyncErrWidth    = 2;

  localparam int unsigned ApbAddrWidth    = 12;
  localparam int unsigned ApbDataWidth    = 32;
  // verilog_format: on

  // ===========================================================================
  // Bus types (defaults of the top's type parameters, P = 8)
  // ===========================================================================

  typedef struct packed {
    logic [ApbAddrWidth-1:0]   paddr;
    logic [2:0]                pprot;
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [ApbDataWidth-1:0]   pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
  } rfl_apb_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] prdata;
    logic                    pready;
    logic                    pslverr;
  } rfl_apb_rsp_t;

  // tuser bit positions
  // verilog_format: off
  localparam int unsigned TuserSos      = 0;
  localparam int unsigned TuserOverflow = 1;
  localparam int unsigned TuserTrunc    = 2;
  localparam int unsigned TuserTa       = 3;
  localparam int unsigned TuserWidth    = 4;
  // verilog_format: on

  typedef struct packed {
    logic                     tvalid;
    logic [7:0][LlrWidth-1:0] tdata;
    logic                     tlast;
    logic [TuserWidth-1:0]    tuser;
  } rfl_axis_req_t;

  typedef struct packed {logic tready;} rfl_axis_rsp_t;

  // ===========================================================================
  // Word sideband (travels with every word from the frontend to the framer)
  // ===========================================================================

  // As set by the sequencer
  typedef struct packed {
    logic rg;
    logic rise;
    logic first;
    logic pre;
    logic dft;
    logic lms;
    logic ta_en;
  } rfl_seq_side_t;

  // From the frontend on. The loops take no word with hold, which the frontend
  // sets from the TA_ASSERT-th word of a run over the threshold, and on ta.
  typedef struct packed {
    logic rg;
    logic rise;
    logic first;
    logic pre;
    logic dft;
    logic lms;
    logic hold;
    logic ta;
  } rfl_side_t;

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  typedef struct packed {
    logic                     restart;
    logic                     last;
    logic                     first;
    logic [FragBitsWidth-1:0] frag_bits;
  } rfl_desc_t;

  typedef enum logic [1:0] {
    FragOk          = 2'd0,
    FragSyncTimeout = 2'd1,
    FragRgDrop      = 2'd2
  } rfl_frag_status_e;

  // ===========================================================================
  // Framer to output buffer
  // ===========================================================================

  typedef enum logic [1:0] {
    ObBeat  = 2'd0,
    ObClose = 2'd1,
    ObEnd   = 2'd2
  } rfl_ob_kind_e;

  typedef struct packed {
    rfl_ob_kind_e               kind;
    logic                       sos;
    logic                       eos;
    logic                       read_end;
    logic                       aborted;
    logic                       trunc;
    logic                       ta;
    logic [SectorBitsWidth-1:0] len_beats;
  } rfl_ob_ctl_t;

  // ===========================================================================
  // Events (clk domain pulses) and IRQ bit positions
  // ===========================================================================

  typedef struct packed {
    logic cmd_abort;
    logic rate_err;
    logic overflow;
    logic ta;
    logic rg_drop;
    logic sync_timeout;
    logic discard;
    logic no_desc;
    logic read_done;
  } rfl_event_t;

  localparam int unsigned EventCount = $bits(rfl_event_t);

  // Sector statistics from the AXIS port
  typedef struct packed {
    logic sent;
    logic overflow;
    logic trunc;
  } rfl_sector_stat_t;

  // ===========================================================================
  // Run-time configuration (register values, captured at a read's start)
  // ===========================================================================

  typedef struct packed {
    logic signed [7:0] p1;
    logic signed [7:0] p2;
    logic [2:0]        wshift;
    logic              wadd;
    logic [7:0]        bias;
  } rfl_pdnp_class_t;

  typedef struct packed {
    // format
    logic [SectorBitsWidth-1:0]        sector_bits;
    logic [31:0]                       sync_pattern;
    logic [5:0]                        sync_len;
    logic [1:0]                        sync_tol;
    logic [BitCountWidth-1:0]          sync_win_start;
    logic [BitCountWidth-1:0]          sync_win_end;
    // acquisition schedule
    logic [BitCountWidth-1:0]          acq_dft_start;
    logic [BitCountWidth-1:0]          acq_dft_end;
    logic [BitCountWidth-1:0]          acq_track;
    logic [BitCountWidth-1:0]          acq_lms;
    logic [BitCountWidth-1:0]          acq_ta;
    logic [BitCountWidth-1:0]          acq_gear;
    // timing loop
    logic [OmegaWidth-1:0]             omega_nom;
    logic [3:0]                        kp_acq;
    logic [3:0]                        ki_acq;
    logic [3:0]                        kp_trk;
    logic [3:0]                        ki_trk;
    logic [7:0]                        lock_thresh;
    logic [7:0]                        lock_count;
    logic signed [7:0]                 zps_trim;
    // timing loop normalization
    logic                              snr_norm_en;
    logic                              pat_norm_en;
    logic                              pd_mask_en;
    logic [1:0]                        pat_window;
    logic [7:0]                        pat_ref;
    logic signed [7:0]                 pat_min;
    logic signed [7:0]                 pat_max;
    logic [SnrLevels-1:0][7:0]         snr_thresh;
    logic [SnrLevels-1:0][7:0]         snr_gain;
    logic [SlopeEntries-1:0][3:0]      slope;
    // frontend
    logic [15:0]                       agc_target;
    logic [GainWidth-1:0]              agc_gain_init;
    logic [3:0]                        agc_mu_pre;
    logic [3:0]                        agc_mu_dd;
    logic [3:0]                        dc_mu_pre;
    logic [3:0]                        dc_mu_dd;
    logic [7:0]                        ta_thresh;
    logic [7:0]                        ta_assert;
    logic [7:0]                        ta_release;
    logic [15:0]                       ta_max;
    logic                              ta_erase;
    // equalizer and detector
    logic [MaxTaps-1:0][TapWidth-1:0]  fir_tap;
    logic [3:0]                        lms_mu;
    logic signed [TargetWidth-1:0]     g0;
    logic signed [TargetWidth-1:0]     g1;
    logic signed [TargetWidth-1:0]     g2;
    logic [3:0]                        llr_scale;
    logic [2:0]                        rel_shift;
    rfl_pdnp_class_t [PdnpClasses-1:0] pdnp;
    logic [Branches-1:0][7:0]          branch_m;
  } rfl_run_cfg_t;

  // ===========================================================================
  // Shared arithmetic
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned TargetLevels     = 4;
  localparam int unsigned TargetLevelWidth = TargetWidth + 2;
  localparam int unsigned LogValueWidth    = 36;
  localparam int unsigned LogCodeWidth     = 11;
  // verilog_format: on

  // Signed level sums of the three-tap target
  function automatic logic [TargetLevels-1:0][TargetLevelWidth-1:0] rfl_target_levels(
      logic signed [TargetWidth-1:0] g0, logic signed [TargetWidth-1:0] g1,
      logic signed [TargetWidth-1:0] g2);
    logic signed [TargetLevelWidth-1:0] tap0;
    logic signed [TargetLevelWidth-1:0] tap1;
    logic signed [TargetLevelWidth-1:0] tap2;
    logic [TargetLevels-1:0][TargetLevelWidth-1:0] sums;
    tap0    = TargetLevelWidth'(g0);
    tap1    = TargetLevelWidth'(g1);
    tap2    = TargetLevelWidth'(g2);
    sums[0] = tap0 + tap1 + tap2;
    sums[1] = tap0 + tap1 - tap2;
    sums[2] = tap0 - tap1 + tap2;
    sums[3] = -tap0 + tap1 + tap2;
    return sums;
  endfunction

  // 16 floor(log2 v) plus the four bits below the leading one, 0 for v < 1
  function automatic logic signed [LogCodeWidth-1:0] rfl_log_code(
      logic signed [LogValueWidth-1:0] value);
    int                             lead;
    logic signed [LogCodeWidth-1:0] fraction;
    lead = -1;
    for (int b = 0; b < LogValueWidth - 1; b++) begin
      if (value[b]) lead = b;
    end
    if (lead < 0) return '0;
    fraction = LogCodeWidth'((value << 4) >> lead) & LogCodeWidth'(15);
    return LogCodeWidth'(16 * lead) + fraction;
  endfunction

endpackage
