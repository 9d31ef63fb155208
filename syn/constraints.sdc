# =============================================================================
# constraints.sdc : clocks, crossings and port delays
# =============================================================================

# Clocks, picoseconds
set clk_period   2500
set pclk_period  5000

create_clock -name clk -period $clk_period [get_ports clk_i]

set clocks [list clk]
if {[llength [get_ports -quiet pclk_i]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk_i]
  lappend clocks pclk
}

# =============================================================================
# Port clocks
# =============================================================================

# Clock-tree latency of the units laid out on their own, in ps, as early and
# late figure per clock. The early figure is the first sink at the fast (BC)
# corner and the late one the last sink at the slow (WC) corner, read from
# the unit's own routed tree. A unit missing here, and the whole block, keep
# their port delays on the clock edge at the port.
set tree_latency {
  rfl_framer    {clk {65 160}}
  rfl_outbuf    {clk {164 408}}
  rfl_sequencer {clk {83 202}}
}

set design [current_design]
set port_clock(clk) clk
set port_clock(pclk) pclk

# The flops of a neighbouring unit sit behind a tree of about the same
# insertion delay, so the port delays of a unit run are referred to a
# virtual clock that carries that latency. A propagated clock launches and
# captures port paths at the port edge and ignores its own tree there.
# The latency is a source latency because clock-tree synthesis marks the
# virtual clock propagated too, which drops a network latency. The early
# figure bounds input holds and output setups, the late one input setups
# and output holds.
if {[dict exists $tree_latency $design]} {
  foreach clock $clocks {
    if {![dict exists $tree_latency $design $clock]} {
      continue
    }
    lassign [dict get $tree_latency $design $clock] early late
    set period [get_property [get_clocks $clock] period]
    set port_clock($clock) ${clock}_port
    create_clock -name ${clock}_port -period $period
    set_clock_latency -source -early $early [get_clocks ${clock}_port]
    set_clock_latency -source -late $late [get_clocks ${clock}_port]

    # Latency of the ideal clock before the tree is built, which propagation
    # replaces
    set_clock_latency $late [get_clocks $clock]
  }
}

# =============================================================================
# Clock crossings
# =============================================================================

# Bound every clk to pclk path by one clk period, clock latency excluded, so
# the bits of a Gray pointer or of a handshake bus arrive within one sample
# of each other at the synchronizer
set crossing_delay $clk_period

if {[llength $clocks] == 2} {
  set clk_side  [get_clocks [lsort -unique [list clk $port_clock(clk)]]]
  set pclk_side [get_clocks [lsort -unique [list pclk $port_clock(pclk)]]]

  set_max_delay -ignore_clock_latency -from $clk_side -to $pclk_side $crossing_delay
  set_max_delay -ignore_clock_latency -from $pclk_side -to $clk_side $crossing_delay

  # The clocks share no edge, so a hold check across them has no meaning
  set_false_path -hold -from $clk_side -to $pclk_side
  set_false_path -hold -from $pclk_side -to $clk_side
}

# =============================================================================
# Port delays
# =============================================================================

# APB side ports belong to pclk, every other port to clk
set pclk_pattern {^(apb_|irq_o|prst_ni|presetn_ni)}
set clock_ports  {clk_i pclk_i}

foreach direction {input output} {
  foreach port [all_${direction}s] {
    set name [get_name $port]
    regsub {\[.*$} $name {} base
    if {[lsearch -exact $clock_ports $base] >= 0} {
      continue
    }
    if {[regexp $pclk_pattern $base] && [lsearch -exact $clocks pclk] >= 0} {
      set clock pclk
      set period $pclk_period
    } else {
      set clock clk
      set period $clk_period
    }
    set_${direction}_delay -clock $port_clock($clock) -max [expr {0.30 * $period}] $port
    set_${direction}_delay -clock $port_clock($clock) -min [expr {0.05 * $period}] $port
  }
}

# The top's reset ports are asserted asynchronously and released through its
# own synchronizers. A unit's reset comes from such a synchronizer and is
# timed like its other inputs.
if {[llength [get_ports -quiet presetn_ni]] > 0} {
  set_false_path -from [get_ports {rst_ni presetn_ni}]
}
