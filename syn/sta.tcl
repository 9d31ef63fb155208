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
# removal behind it. Here each such unit's reset loads are put behind one
# buffer, as in its layout, and the release is bounded at that buffer by the
# same budget. The loads outside every laid-out unit keep their own checks.
set laid_out  $::env(RFL_PNR_UNITS)
set port_cell [lindex [get_lib_cells */BUFx2_ASAP7_75t_R] 0]
set budget    0.30

# Synthesis dissolves the register block into the top, so its loads are
# known by their instance prefix
set dissolved {u_regs}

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

# Sort the loads of a reset net into laid-out units, keyed by the instance,
# prefix and net of their port buffer, and loads outside them. Buffers and
# inverters outside the units are followed.
proc sort_loads {net skip} {
  global laid_out dissolved units sinks
  foreach pin [net_pins $net] {
    if {[get_property $pin direction] ne "input"} {
      continue
    }
    set inst [$pin instance]
    set name [get_full_name $inst]
    set prefix ""
    foreach unit $dissolved {
      if {[string match $unit.* $name]} {
        set prefix $unit.
      }
    }
    if {$prefix ne ""} {
      dict lappend units [list [$net instance] $prefix $net] $pin
    } elseif {[$pin is_leaf]} {
      if {[lsearch -exact $skip $name] >= 0} {
        continue
      }
      set cell [$inst liberty_cell]
      if {[$cell is_buffer] || [$cell is_inverter]} {
        sort_loads [[$inst find_pin Y] net] $skip
      } else {
        lappend sinks $pin
      }
    } elseif {[[$pin term] net] eq "NULL"} {
      continue
    } elseif {[lindex [split [[$inst cell] name] "\$"] 0] in $laid_out} {
      set inner [[$pin term] net]
      dict set units [list $inst "" $inner] [net_pins $inner]
    } else {
      sort_loads [[$pin term] net] $skip
    }
  }
}

# One buffer in front of a unit's loads
proc buffer_loads {parent prefix driver pins label} {
  global port_cell
  set buffer [sta::make_instance_cmd ${prefix}reset_port_buffer_$label $port_cell $parent]
  set net [sta::make_net_cmd ${prefix}reset_port_$label $parent]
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
  set ports($label) {}
  set sinks {}
  set units {}
  if {[llength $flops] == 0 || [llength [get_clocks -quiet $clock]] == 0} {
    fail "reset $label: no synchronizer $inst on $clock"
    continue
  }
  # The last stage is the flop whose loads lie beyond the synchronizer
  set skip [lmap flop $flops {get_full_name $flop}]
  set sync_flops($label) {}
  foreach flop $flops {
    set count [expr {[dict size $units] + [llength $sinks]}]
    foreach pin [get_pins -of_objects $flop -filter "direction == output"] {
      sort_loads [$pin net] $skip
    }
    if {[dict size $units] + [llength $sinks] > $count} {
      lappend sync_flops($label) $flop
    }
  }
  if {[llength $sync_flops($label)] == 0} {
    fail "reset $label: no load beyond the synchronizer $inst"
  }
  set index 0
  dict for {key pins} $units {
    lassign $key parent prefix driver
    lappend ports($label) [buffer_loads $parent $prefix $driver $pins $label$index]
    incr index
  }
  set sink_pins($label) $sinks
  set limit($label) [expr {$budget * [get_property [get_clocks $clock] period]}]
  set port_inputs($label) [lmap buffer $ports($label) {$buffer find_pin A}]
  foreach pin $port_inputs($label) {
    set port_input([get_full_name $pin]) $label
  }
  if {[llength $ports($label)] > 0} {
    set_max_delay $limit($label) -from $sync_flops($label) -to $port_inputs($label)
    set_false_path -from $sync_flops($label) -through [lmap buffer $ports($label) {$buffer find_pin Y}]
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
  puts [format "reset %-7s %d port buffers within %.0f ps, %d loads outside the units" $label \
    [llength $port_inputs($label)] $limit($label) [llength $sink_pins($label)]]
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
      if {[llength $sink_pins($label)] > 0 && $others == 0} {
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
      set where [get_full_name [get_property $path endpoint]]
    }
  }
  if {$earliest ne ""} {
    puts [format "reset %-7s earliest BC  arrival %6.1f ps  at %s, not checked" $label \
      $earliest $where]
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
