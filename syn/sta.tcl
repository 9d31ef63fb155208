# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

set platform $::env(PLATFORM_DIR)
set results  $::env(RFL_SYNTH_RESULTS)
set macros   {fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64}

# Slow corner libraries
foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  read_liberty $lib
}
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}

read_verilog $results/1_2_yosys.v
link_design rfl_rdc
read_sdc $results/1_2_yosys.sdc

# Before placement the reset nets are unbuffered, so the synchronized resets
# are timed only after placement, when the flow has built their trees
set_false_path -from [get_cells *reset_sync*]

# =============================================================================
# Summary
# =============================================================================

report_wns
report_tns
report_checks -path_delay max -format end -group_path_count 5

# Worst setup slack per unit
set paths [find_timing_paths -path_delay max -group_path_count 50000 -endpoint_path_count 1 \
  -sort_by_slack]
array set worst {}
foreach path $paths {
  set name [get_full_name [get_property $path endpoint]]
  set unit [lindex [split $name "/."] 0]
  if {![string match u_* $unit]} {
    set unit ports
  }
  set slack [get_property $path slack]
  if {![info exists worst($unit)] || $slack < $worst($unit)} {
    set worst($unit) $slack
    set where($unit) $name
  }
}
puts "worst slack per unit (ps)"
foreach unit [lsort [array names worst]] {
  puts [format "  %-16s %8.1f  %s" $unit $worst($unit) $where($unit)]
}

# =============================================================================
# Recursions: the loops that must close in one clock
# =============================================================================

foreach {label pattern} $::env(RFL_RECURSIONS) {
  set pins [get_pins $pattern]
  if {[llength $pins] == 0} {
    puts "recursion $label: no register matches $pattern"
    exit 1
  }
  set path [lindex [find_timing_paths -path_delay max -to $pins -group_path_count 1] 0]
  puts [format "recursion %-22s slack %8.1f ps  to %s" $label [get_property $path slack] \
    [get_full_name [get_property $path endpoint]]]
}

# The run fails on any negative setup slack
if {[worst_slack -max] < 0} {
  puts "setup slack is negative"
  exit 1
}
