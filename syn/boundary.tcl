# Paths between the units of a hierarchical netlist, split at the unit ports (OpenSTA)

proc fail {message} {
  puts "boundary: FAILED, $message"
  exit 1
}

foreach name {BOUNDARY_LIBS BOUNDARY_NETLIST BOUNDARY_TOP BOUNDARY_SDC BOUNDARY_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    fail "$name is not set"
  }
}

# Netlist, slow corner libraries and constraints
foreach lib $::env(BOUNDARY_LIBS) {
  if {[catch {read_liberty $lib} message]} {
    fail "cannot read $lib: $message"
  }
}
if {[catch {
  read_verilog $::env(BOUNDARY_NETLIST)
  link_design $::env(BOUNDARY_TOP)
  read_sdc $::env(BOUNDARY_SDC)
} message]} {
  fail "cannot read the design: $message"
}
foreach inst [sta::network_leaf_instances] {
  if {[$inst liberty_cell] eq "NULL"} {
    fail "[get_full_name $inst] has no library cell"
  }
}

set clocks [all_clocks]
if {[llength $clocks] != 1} {
  fail "[llength $clocks] clocks in $::env(BOUNDARY_SDC), one expected"
}
set period [get_property [lindex $clocks 0] period]
# Port budget of 30% less a wire allowance of 10%
set limit [expr {$period * 0.20}]
set top [sta::top_instance]

# Units are the hierarchical children of the top, glue its own gates
set units [dict create]
set glue [dict create]
set children [$top child_iterator]
while {[$children has_next]} {
  set inst [$children next]
  if {[$inst is_leaf]} {
    dict set glue $inst 1
  } else {
    dict set units $inst [get_full_name $inst]
  }
}
$children finish
foreach inst [all_registers -cells] {
  dict unset glue $inst
}
if {[dict size $units] < 2} {
  fail "$::env(BOUNDARY_TOP) has fewer than two units"
}

proc pins_of {object} {
  set pins {}
  set iterator [$object pin_iterator]
  while {[$iterator has_next]} {
    lappend pins [$iterator next]
  }
  $iterator finish
  return $pins
}

proc leaf_pins {pin kind prefix} {
  set pins {}
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[$other is_leaf] && [$other is_$kind]
        && ($prefix eq "" || [string first $prefix [get_full_name $other]] == 0)} {
      lappend pins $other
    }
  }
  $iterator finish
  return $pins
}

# Unit input pins fed by a net, directly or through the top's own gates
proc loader_pins {net} {
  global glue units
  set found {}
  set pending [list $net 0]
  set seen [dict create $net 1]
  while {[llength $pending]} {
    set pending [lassign $pending net through]
    foreach pin [pins_of $net] {
      set inst [$pin instance]
      if {[sta::pin_direction $pin] ne "input"} {
        continue
      }
      if {[dict exists $units $inst]} {
        lappend found $pin $through
      } elseif {[dict exists $glue $inst]} {
        foreach out [pins_of $inst] {
          set next [$out net]
          if {[sta::pin_direction $out] eq "output" && $next ne "NULL" && ![dict exists $seen $next]} {
            dict set seen $next 1
            lappend pending $next 1
          }
        }
      }
    }
  }
  return $found
}

# Worst arrival or required time per edge, empty where no path is timed
proc time_of {value} {
  if {[string is double -strict $value] && abs($value) < 1e9} {
    return $value
  }
  return ""
}

proc arrival {pins edge} {
  set worst ""
  foreach pin $pins {
    set value [time_of [get_property $pin arrival_max_$edge]]
    if {$value ne "" && ($worst eq "" || $value > $worst)} {
      set worst $value
    }
  }
  return $worst
}

proc required {pins edge} {
  set worst ""
  foreach pin $pins {
    set arrival [time_of [get_property $pin arrival_max_$edge]]
    set slack [time_of [get_property $pin slack_max_$edge]]
    if {$arrival ne "" && $slack ne "" && ($worst eq "" || $arrival + $slack < $worst)} {
      set worst [expr {$arrival + $slack}]
    }
  }
  return $worst
}

sta::find_requireds

# One row per driving pin and loading unit pin
set rows {}
dict for {unit unit_name} $units {
  foreach pin [pins_of $unit] {
    set net [$pin net]
    if {[sta::pin_direction $pin] ne "output" || $net eq "NULL"} {
      continue
    }
    set drivers [leaf_pins $pin driver ""]
    foreach {load through} [loader_pins $net] {
      set loader [$load instance]
      if {$loader eq $unit} {
        continue
      }
      set loads [leaf_pins $load load "[dict get $units $loader]/"]
      set best ""
      foreach edge {rise fall} {
        set arrival [arrival $drivers $edge]
        set required [required $loads $edge]
        if {$arrival ne "" && $required ne ""} {
          set driving $arrival
          set loading [expr {$period - $required}]
          set fit [expr {min($driving, $loading)}]
          if {$best eq "" || $fit > [lindex $best 0]} {
            set best [list $fit $driving $loading]
          }
        }
      }
      if {$best ne ""} {
        lassign $best fit driving loading
        set status [expr {$fit > $limit ? "FAIL" : "PASS"}]
        set note [expr {$through ? "through top-level gates" : ""}]
      } else {
        set status UNTIMED
        set driving ""
        set loading ""
        if {![llength $drivers]} {
          set note "no driver"
        } elseif {![llength $loads]} {
          set note "no load"
        } elseif {[arrival $drivers rise] eq "" && [arrival $drivers fall] eq ""} {
          set note "no arrival"
        } else {
          set note "no required time"
        }
      }
      lappend rows [list $status [get_full_name $pin] [get_full_name $load] $driving $loading $note]
    }
  }
}
if {![llength $rows]} {
  fail "no net between two units of $::env(BOUNDARY_TOP)"
}

proc ps {value} {
  return [expr {$value eq "" ? "-" : [format %.1f $value]}]
}

# Every row in the report
set report [open $::env(BOUNDARY_REPORT) w]
puts $report "status driver loader driving_ps loading_ps note"
foreach row [lsort -index 1 $rows] {
  lassign $row status driver loader driving loading note
  puts $report [string trim "$status $driver $loader [ps $driving] [ps $loading] $note"]
}
close $report

# Bits of one bus to one bus are grouped, with the worst failing bit shown
proc margin {row} {
  lassign $row status driver loader driving loading
  return [expr {$driving eq "" ? 0 : min($driving, $loading)}]
}

set buses [dict create]
foreach row $rows {
  regsub {\[[0-9]+\]$} [lindex $row 1] "" driver_bus
  regsub {\[[0-9]+\]$} [lindex $row 2] "" loader_bus
  dict lappend buses "$driver_bus -> $loader_bus" $row
}

set failing {}
set untimed {}
dict for {bus members} $buses {
  set worst ""
  set count 0
  set reasons [dict create]
  foreach row $members {
    lassign $row status driver loader driving loading note
    if {$status eq "FAIL"} {
      incr count
      if {$worst eq "" || [margin $row] > [margin $worst]} {
        set worst $row
      }
    } elseif {$status eq "UNTIMED"} {
      dict incr reasons $note
    }
  }
  set bits [llength $members]
  if {$worst ne ""} {
    lassign $worst status driver loader driving loading note
    set line "  $driver [ps $driving] ps -> $loader [ps $loading] ps"
    if {$bits > 1} {
      append line ", $count of $bits bits"
    }
    if {$note ne ""} {
      append line ", $note"
    }
    lappend failing [list [margin $worst] $line]
  }
  dict for {reason count} $reasons {
    lappend untimed "  $bus: $reason[expr {$bits > 1 ? ", $count of $bits bits" : ""}]"
  }
}

puts "boundary: $::env(BOUNDARY_TOP), [dict size $units] units, limit [ps $limit] ps on each half"
if {[llength $failing]} {
  puts "Failing nets, worst bit of each bus (driver pin, driving half -> loader pin, loading half)"
  foreach line [lsort -real -decreasing -index 0 $failing] {
    puts [lindex $line 1]
  }
}
if {[llength $untimed]} {
  puts "Untimed nets"
  puts [join $untimed \n]
}

# Summary
set counts [dict create PASS 0 FAIL 0 UNTIMED 0]
set nets [dict create]
foreach row $rows {
  dict incr counts [lindex $row 0]
  dict set nets [lindex $row 1] 1
}
puts [format "boundary: %d nets between units, %d driver/loader pairs: %d passed, %d failed, %d untimed" \
  [dict size $nets] [llength $rows] [dict get $counts PASS] [dict get $counts FAIL] \
  [dict get $counts UNTIMED]]
puts "boundary: every pair is listed in $::env(BOUNDARY_REPORT)"
if {[dict get $counts FAIL]} {
  fail "both halves over [ps $limit] ps on [dict get $counts FAIL] of the pairs"
}
if {![dict get $counts PASS]} {
  fail "no pair between units is timed"
}
puts "boundary: PASS"
