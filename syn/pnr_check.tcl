# =============================================================================
# pnr_check.tcl : routing and timing checks of a finished unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures 0

proc check {ok message} {
  global failures
  if {$ok} {
    puts "pass: $message"
  } else {
    puts "FAIL: $message"
    incr failures
  }
}

# =============================================================================
# Routing
# =============================================================================

check [design_is_routed -verbose] "every net routed"

# The router's own count after its last iteration
set metrics $::env(LOG_DIR)/5_2_route.json
set drc_errors ""
if {[file exists $metrics]} {
  set stream [open $metrics]
  regexp {"detailedroute__route__drc_errors":\s*(\d+)} [read $stream] -> drc_errors
  close $stream
}
check [expr {$drc_errors eq "0"}] "router DRC violations: $drc_errors"

# =============================================================================
# Timing at both corners
# =============================================================================

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1 -sort_by_slack] 0]
    if {$path eq ""} {
      check 0 "$check at $corner: no constrained path"
      continue
    }
    set slack [get_property $path slack]
    check [expr {$slack >= 0}] [format "%s slack at %s %.1f ps to %s" $check $corner $slack \
      [get_full_name [get_property $path endpoint]]]
    report_checks -path_delay $delay -scenes $corner -format full
  }
}

# =============================================================================
# Clock tree
# =============================================================================

# First and last sink of each tree at both corners, the figures that the port
# clock latency of the unit is taken from
set tree_clocks [get_clocks -quiet {clk pclk}]
foreach corner {WC BC} {
  puts "clock tree at $corner"
  report_clock_latency -clocks $tree_clocks -scenes $corner -digits 1
}

puts "hold buffers: [llength [get_cells -quiet hold*]]"

report_design_area

if {$failures == 0} {
  puts "layout checks passed"
}
