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

# =============================================================================
# Reset nets
# =============================================================================

# A unit laid out on its own takes its reset at an input port within the
# port budget, and its layout buffers that port and times recovery and
# removal behind it. Here the reset loads of each such unit are put behind
# one buffer, as in its layout, and the release is bounded at that buffer by
# the same budget. The loads of each shell that is not laid out are put
# behind one buffer too, the coarsest tree that a layout would build, and
# keep their own checks.
set laid_out  $::env(RFL_PNR_UNITS)
set port_cell [lindex [get_lib_cells */BUFx2_ASAP7_75t_R] 0]
set budget    0.30

# Laid-out units that synthesis dissolves into their parents
set dissolved {
  u_regs u_equalizer/u_window u_timing/u_norm u_timing/u_lock u_sova/u_side_fifo
}

set resets {
  channel u_chan_reset_sync clk
  APB     u_apb_reset_sync  pclk
}

proc net_pins {net} {
  set pins {}
  set iter [$net pin_iterator]
  while {[$iter has_next]} {
    lappend pins [$iter next]
  }
  $iter finish
  return $pins
}

# Sort the loads of a reset net into groups, one for each module instance
# and each unit dissolved into its parent, keyed by the parent, name prefix
# and net of the group's buffer. Buffers and inverters between are followed.
proc sort_loads {net skip} {
  global laid_out dissolved groups
  set parent [$net instance]
  foreach pin [net_pins $net] {
    if {[get_property $pin direction] ne "input"} {
      continue
    }
    set inst [$pin instance]
    set name [get_name $inst]
    if {[lsearch -exact $skip [get_full_name $inst]] >= 0} {
      continue
    }
    set dotted [expr {[string first . $name] > 0}]
    set prefix [lindex [split $name .] 0].
    foreach unit $dissolved {
      if {[string match $unit.* [get_full_name $inst]]} {
        set prefix [string range $unit [expr {[string length [get_full_name $inst]] \
          - [string length $name]}] end].
      }
    }
    if {![$pin is_leaf] && [lindex [split [[$inst cell] name] "\$"] 0] in $laid_out} {
      set inner [[$pin term] net]
      if {$inner ne "NULL"} {
        dict set groups [list $inst "" $inner] [net_pins $inner]
      }
    } elseif {$dotted} {
      dict lappend groups [list $parent $prefix $net] $pin
    } elseif {![$pin is_leaf]} {
      if {[[$pin term] net] ne "NULL"} {
        sort_loads [[$pin term] net] $skip
      }
    } elseif {[[$inst liberty_cell] is_buffer] || [[$inst liberty_cell] is_inverter]} {
      sort_loads [[$inst find_pin Y] net] $skip
    } else {
      dict lappend groups [list $parent "" $net] $pin
    }
  }
}

# One buffer in front of a group of loads
proc buffer_loads {parent prefix driver pins name} {
  global port_cell
  set buffer [sta::make_instance_cmd ${prefix}${name}_buffer $port_cell $parent]
  set net [sta::make_net_cmd ${prefix}${name}_net $parent]
  foreach pin $pins {
    set inst [$pin instance]
    set port [$pin port]
    sta::disconnect_pin_cmd $pin
    sta::connect_pin_cmd $inst $port $net
  }
  set cell [$buffer cell]
  sta::connect_pin_cmd $buffer [$cell find_port A] $driver
  sta::connect_pin_cmd $buffer [$cell find_port Y] $net
  return $buffer
}

# OpenSTA warns that a buffer input is no endpoint, and then times it as an
# internal one
suppress_msg 1551

foreach {label inst clock} $resets {
  set flops [get_cells -quiet -filter "ref_name =~ DFF*" [list $inst* $inst/*]]
  if {[llength $flops] == 0 || [llength [get_clocks -quiet $clock]] == 0} {
    fail "reset $label: no synchronizer $inst on $clock"
    continue
  }

  # The last stage is the flop whose loads lie beyond the synchronizer
  set skip [lmap flop $flops {get_full_name $flop}]
  set sync_flops($label) {}
  set groups {}
  foreach flop $flops {
    set count [dict size $groups]
    foreach pin [get_pins -of_objects $flop -filter "direction == output"] {
      sort_loads [$pin net] $skip
    }
    if {[dict size $groups] > $count} {
      lappend sync_flops($label) $flop
    }
  }
  if {[llength $sync_flops($label)] == 0} {
    fail "reset $label: no load beyond the synchronizer $inst"
  }

  set port_inputs($label) {}
  set port_outputs {}
  set shells($label) 0
  set index 0
  dict for {key pins} $groups {
    lassign $key parent prefix driver
    set path [string trimleft [get_full_name $parent]/[string trimright $prefix .] /]
    set unit [expr {$prefix eq "" && [$parent cell] ne [[sta::top_instance] cell]
      && [lindex [split [[$parent cell] name] "\$"] 0] in $laid_out}]
    if {$unit || $path in $dissolved} {
      set buffer [buffer_loads $parent $prefix $driver $pins reset_port_${label}$index]
      lappend port_inputs($label) [$buffer find_pin A]
      lappend port_outputs [$buffer find_pin Y]
      set port_input([get_full_name [$buffer find_pin A]]) $label
    } else {
      buffer_loads $parent $prefix $driver $pins reset_shell_${label}$index
      incr shells($label)
    }
    incr index
  }
  set limit($label) [expr {$budget * [get_property [get_clocks $clock] period]}]
  if {[llength $port_inputs($label)] > 0} {
    set_max_delay $limit($label) -from $sync_flops($label) -to $port_inputs($label)
    set_false_path -from $sync_flops($label) -through $port_outputs
  }
}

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

# Worst setup slack per unit at each corner, the reset release apart
foreach corner {WC BC} {
  set paths [find_timing_paths -path_delay max -scenes $corner -group_path_count 50000 \
    -endpoint_path_count 1 -sort_by_slack]
  array unset worst
  array unset where
  foreach path $paths {
    set name [get_full_name [get_property $path endpoint]]
    if {[info exists port_input($name)]} {
      continue
    }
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
# Reset release
# =============================================================================

# The release at each unit's port buffer, and every check on the loads
# outside the units
foreach {label inst clock} $resets {
  if {![info exists limit($label)]} {
    continue
  }
  puts [format "reset %-7s %d unit ports within %.0f ps, %d shell buffers" $label \
    [llength $port_inputs($label)] $limit($label) $shells($label)]
  foreach corner {WC BC} {
    foreach delay {max min} {
      array unset worst
      foreach path [find_timing_paths -path_delay $delay -scenes $corner \
        -from $sync_flops($label) -group_path_count 1 -sort_by_slack] {
        set pin [get_property $path endpoint]
        if {[info exists port_input([get_full_name $pin])]} {
          set check release
        } elseif {[get_property $pin lib_pin_name] in {RESETN SETN}} {
          set check [dict get {max recovery min removal} $delay]
        } else {
          set check [dict get {max setup min hold} $delay]
        }
        if {![info exists worst($check)] || [get_property $path slack] < [get_property $worst($check) slack]} {
          set worst($check) $path
        }
      }
      foreach check [lsort [array names worst]] {
        set slack [path_slack $worst($check)]
        puts [format "reset %-7s %-8s %s  slack %8s ps  to %s" $label $check $corner $slack \
          [get_full_name [get_property $worst($check) endpoint]]]
        if {$slack < 0} {
          fail "reset $label $check slack negative at $corner"
        }
      }
      if {$delay eq "max" && [llength $port_inputs($label)] > 0 && ![info exists worst(release)]} {
        fail "reset $label: no release check at $corner"
      }
      set others [expr {[array size worst] - [info exists worst(release)]}]
      if {$shells($label) > 0 && $others == 0} {
        fail "reset $label: no $delay check outside the units at $corner"
      }
    }
  }

  if {[llength $port_inputs($label)] == 0} {
    continue
  }

  # The units take the release no earlier than 5 % of the period, which
  # depends on the top-level clock tree and wiring
  set earliest ""
  foreach path [find_timing_paths -path_delay min -scenes BC -from $sync_flops($label) \
    -to $port_inputs($label) -unconstrained -group_path_count 1000 -endpoint_path_count 1] {
    set arrival [get_property [lindex [get_property $path points] end] arrival]
    if {$earliest eq "" || $arrival < $earliest} {
      set earliest $arrival
      set earliest_at [get_full_name [get_property $path endpoint]]
    }
  }
  if {$earliest ne ""} {
    puts [format "reset %-7s earliest BC  arrival %6.1f ps  at %s, not checked" $label \
      $earliest $earliest_at]
  }
  report_checks -path_delay max -scenes WC -from $sync_flops($label) -to $port_inputs($label) \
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
