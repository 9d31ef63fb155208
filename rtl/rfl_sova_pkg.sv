// =============================================================================
// rfl_sova_pkg.sv : detector widths and schedule constants
// =============================================================================

package rfl_sova_pkg;

  import rfl_pkg::*;

  // ===========================================================================
  // Trellis and arithmetic widths
  // ===========================================================================

  localparam int unsigned States = 16;
  localparam int unsigned StateWidth = 4;
  localparam int unsigned PmWidth = 12;
  localparam int unsigned BmWidth = 8;
  localparam int unsigned RelWidth = 7;
  localparam int unsigned RelShiftWidth = 3;
  localparam int unsigned MultipleWidth = 9;
  localparam int unsigned ZWidth = 9;
  localparam int unsigned QWidth = 6;
  localparam int unsigned SquareWidth = 12;
  localparam int unsigned ScaleWidth = 4;

  localparam int unsigned BmMax = 2 ** BmWidth - 1;
  localparam int unsigned RelMax = 2 ** RelWidth - 1;
  localparam int unsigned QMax = 2 ** QWidth - 1;
  localparam int unsigned LlrMax = 2 ** (LlrWidth - 1) - 1;

  typedef logic [YWidth-1:0] y_t;
  typedef logic [MultipleWidth-1:0] multiple_t;
  typedef multiple_t [2:0] multiples_t;
  typedef logic signed [ZWidth-1:0] z_t;
  typedef logic [QWidth-1:0] q_t;
  typedef logic [SquareWidth-1:0] square_t;
  typedef logic [BmWidth-1:0] bm_t;
  typedef logic [PmWidth-1:0] pm_t;
  typedef logic [RelWidth-1:0] rel_t;
  typedef logic [RelShiftWidth-1:0] rel_shift_t;
  typedef logic [LlrWidth-1:0] llr_t;

  // ===========================================================================
  // Storage sizes
  // ===========================================================================

  // Sample ring entries of two words, collector words and sideband entries
  localparam int unsigned RingDepth = 128;
  localparam int unsigned RingAddrWidth = 7;
  localparam int unsigned CollDepth = 128;
  localparam int unsigned CollAddrWidth = 7;
  localparam int unsigned SidePack = 8;
  localparam int unsigned TickWidth = 8;

  // ===========================================================================
  // Engine pipeline
  // ===========================================================================

  // Cycles from the sample select of step i to the LLR of the bit made final
  // at step i
  localparam int unsigned LlrDelay = 11;

  // Cycles from the sample select of step i to its ACS
  localparam int unsigned AcsDelay = 7;

  // ===========================================================================
  // Derived schedule
  // ===========================================================================

  // Window W = A + B + D + D/2, the same as rfl_sova_window
  function automatic int unsigned sova_window(int unsigned warmup, int unsigned block,
                                              int unsigned depth);
    return warmup + block + depth + depth / 2;
  endfunction

  // Engines N_E = ceil(P W / B), the same as rfl_sova_engines
  function automatic int unsigned sova_engines(int unsigned lanes, int unsigned window,
                                               int unsigned block);
    return (lanes * window + block - 1) / block;
  endfunction

  // Ring entries read by an engine for one window
  function automatic int unsigned sova_fetches(int unsigned lanes, int unsigned window);
    return (window + 2 * lanes - 1) / (2 * lanes);
  endfunction

  // Ticks from a word's arrival to the collector read of its LLRs
  function automatic int unsigned sova_read_delay(int unsigned lanes, int unsigned window,
                                                  int unsigned block);
    return window - block / lanes + 3 * lanes + LlrDelay + 3;
  endfunction

  function automatic int unsigned sova_side_depth(int unsigned read_delay);
    return 2 ** $clog2((read_delay + 2 * SidePack - 1) / SidePack + 1);
  endfunction

endpackage
