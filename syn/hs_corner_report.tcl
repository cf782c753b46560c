# Slack at each corner and at the ports, the final constraints, and unrouted nets

set report [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]

# Worst slack of the paths from or to the given ports, or none without paths
proc worst_port_slack {corner min_max direction ports} {
  set paths [find_timing_paths -$direction $ports -path_delay $min_max -scenes $corner \
    -group_path_count 1 -sort_by_slack]
  set worst ""
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return none
  }
  return [format %.2f $worst]
}

# Whole design
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    puts $report [format "corner %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

# Paths that start at an input or end at an output, the reset included
set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [worst_port_slack $corner $min_max from $input_ports]
    puts $report "corner $corner input $check worst $worst"
    set worst [worst_port_slack $corner $min_max to $output_ports]
    puts $report "corner $corner output $check worst $worst"
  }
}

# We read the clock's uncertainty and the ports' reference pins back from
# the constraints as written here, because the timer has no query for them.
set constraints [file join $::env(REPORTS_DIR) 6_corners.sdc]
write_sdc $constraints
set stream [open $constraints]
set lines [split [string map [list "\\\n" " "] [read $stream]] \n]
close $stream

set uncertainty [dict create setup none hold none]
set pin_uncertainties 0
set unreferenced {}
foreach line $lines {
  if {[regexp {^set_clock_uncertainty (-setup |-hold )?([-0-9.]+) (.+)$} $line -> side value object]} {
    if {[string match {*get_pins*} $object] || [string match {*get_ports*} $object]} {
      incr pin_uncertainties
    } elseif {$side eq ""} {
      dict set uncertainty setup $value
      dict set uncertainty hold $value
    } else {
      dict set uncertainty [string trim $side " -"] $value
    }
  } elseif {[regexp {^set_(input|output)_delay } $line] && ![string match {* -reference_pin *} $line]} {
    if {[regexp {\[get_ports \{([^\}]*)\}\]\s*$} $line -> ports]
        || [regexp {\[get_ports ([^\s\[\]]+)\]\s*$} $line -> ports]} {
      lappend unreferenced {*}$ports
    }
  }
}

foreach side {setup hold} {
  set value [dict get $uncertainty $side]
  if {$value ne "none"} {
    dict set uncertainty $side [format %.2f $value]
  }
}
puts $report [format "clock uncertainty setup %s hold %s pins %d" \
  [dict get $uncertainty setup] [dict get $uncertainty hold] $pin_uncertainties]
puts $report "ports timed from the ideal clock edge [llength [lsort -unique $unreferenced]]"

# Signal nets without wires
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
close $report
