# =============================================================================
# sta.tcl : timing of the synthesized netlist at both corners
# =============================================================================

set platform $::env(PLATFORM_DIR)
set results  $::env(RFL_SYNTH_RESULTS)
set macros   {fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64}
set failures {}

proc fail {message} {
  global failures
  puts "FAIL: $message"
  lappend failures $message
}

# Slow (WC) and fast (BC) corner libraries, the releases the flow reads
set libraries {
  AO_RVT_%s_nldm_211120.lib.gz
  INVBUF_RVT_%s_nldm_220122.lib.gz
  OA_RVT_%s_nldm_211120.lib.gz
  SEQ_RVT_%s_nldm_220123.lib
  SIMPLE_RVT_%s_nldm_211120.lib.gz
}

define_corners WC BC
foreach {corner tag} {WC SS BC FF} {
  foreach library $libraries {
    read_liberty -corner $corner $platform/lib/NLDM/asap7sc7p5t_[format $library $tag]
  }
  foreach macro $macros {
    read_liberty -corner $corner $platform/lib/NLDM/$macro.lib
  }
}

read_verilog $results/1_2_yosys.v
link_design rfl_rdc
read_sdc $results/1_2_yosys.sdc

# Before placement the reset nets are unbuffered, so the synchronized resets
# are timed only after placement, when the flow has built their trees
set_false_path -from [get_cells *reset_sync*]

proc path_slack {path} {
  if {$path eq ""} {
    return ""
  }
  return [format "%.1f" [get_property $path slack]]
}

# =============================================================================
# Summary
# =============================================================================

puts "worst setup slack, slow corner"
report_worst_slack -max
report_tns -max
report_checks -path_delay max -scenes WC -format end -group_path_count 5
puts "worst setup slack, fast corner"
report_checks -path_delay max -scenes BC -format end -group_path_count 5

# Worst setup slack per unit at each corner
foreach corner {WC BC} {
  set paths [find_timing_paths -path_delay max -scenes $corner -group_path_count 50000 \
    -endpoint_path_count 1 -sort_by_slack]
  array unset worst
  array unset where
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
  puts "worst slack per unit, $corner (ps)"
  foreach unit [lsort [array names worst]] {
    puts [format "  %-16s %8.1f  %s" $unit $worst($unit) $where($unit)]
  }
}
report_checks -path_delay max -scenes WC -format full -fields {fanout capacitance}

# =============================================================================
# Recursions: the loops that must close in one clock
# =============================================================================

foreach {label pattern} $::env(RFL_RECURSIONS) {
  set pins [get_pins -quiet $pattern]
  if {[llength $pins] == 0} {
    fail "recursion $label: no register matches $pattern"
    continue
  }
  set path [lindex [find_timing_paths -path_delay max -scenes WC -to $pins \
    -group_path_count 1 -sort_by_slack] 0]
  if {$path eq ""} {
    fail "recursion $label: no timed path to $pattern"
    continue
  }
  puts [format "recursion %-22s slack %8s ps  to %s" $label [path_slack $path] \
    [get_full_name [get_property $path endpoint]]]
}

# =============================================================================
# Clock gates
# =============================================================================

# Every gated clock must come from the library's integrated clock gate, with
# no latch anywhere in the netlist
set gates   [get_cells -hierarchical -quiet -filter "ref_name =~ ICG*"]
set latches {}
foreach cell [all_registers -level_sensitive -cells] {
  if {![string match ICG* [get_property $cell ref_name]]} {
    lappend latches [get_full_name $cell]
  }
}
puts "clock gates: [llength $gates] ICG cells, [llength $latches] latches"
if {[llength $gates] == 0} {
  fail "no ICG cell in the netlist"
}
if {[llength $latches] > 0} {
  fail "latches in the netlist: [lrange $latches 0 9]"
}

set enables [get_pins -quiet -of_objects $gates -filter "direction == input && name == ENA"]
foreach {check delay} {setup max hold min} {
  foreach corner {WC BC} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -to $enables \
      -group_path_count 1 -sort_by_slack] 0]
    if {$path eq ""} {
      fail "no $check check to the ICG enables at $corner"
      continue
    }
    set slack [path_slack $path]
    puts [format "clock gate %-5s %s  slack %8s ps  to %s" $check $corner $slack \
      [get_full_name [get_property $path endpoint]]]
    if {$slack < 0} {
      fail "clock gate $check slack negative at $corner"
    }
  }
}
report_checks -path_delay max -scenes WC -to $enables -format full
report_checks -path_delay min -scenes BC -to $enables -format full

# =============================================================================
# Clock crossings
# =============================================================================

foreach {from to} {clk pclk pclk clk} {
  set path [lindex [find_timing_paths -path_delay max -scenes WC -from [get_clocks $from] \
    -to [get_clocks $to] -group_path_count 1 -sort_by_slack] 0]
  if {$path eq ""} {
    fail "no crossing path from $from to $to"
    continue
  }
  puts [format "crossing %-4s to %-4s slack %8s ps  to %s" $from $to [path_slack $path] \
    [get_full_name [get_property $path endpoint]]]
  report_checks -path_delay max -scenes WC -from [get_clocks $from] -to [get_clocks $to] \
    -format full
}

# =============================================================================
# Result
# =============================================================================

# Setup is judged at the slow corner. Hold is left to the layout, where the
# clock trees exist.
set worst_setup [sta::worst_slack_cmd max]
if {$worst_setup < 0} {
  fail "setup slack is negative"
}
if {[llength $failures] > 0} {
  exit 1
}
