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
# Clock crossings
# =============================================================================

# Bound every clk to pclk path by one clk period, clock latency excluded, so
# the bits of a Gray pointer or of a handshake bus arrive within one sample
# of each other at the synchronizer
set crossing_delay $clk_period

if {[llength $clocks] == 2} {
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $crossing_delay
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $crossing_delay

  # The clocks share no edge, so a hold check across them has no meaning
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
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
    set_${direction}_delay -clock $clock -max [expr {0.30 * $period}] $port
    set_${direction}_delay -clock $clock -min [expr {0.05 * $period}] $port
  }
}

# The top's reset ports are asserted asynchronously and released through its
# own synchronizers. A unit's reset comes from such a synchronizer and is
# timed like its other inputs.
if {[llength [get_ports -quiet presetn_ni]] > 0} {
  set_false_path -from [get_ports {rst_ni presetn_ni}]
}
