# Port delays counted from the clock tree, from inside the CTS stage

# Every port delay gets one of this unit's clock sinks as its reference pin,
# for the reason given in the SDC. A reference pin carries the clock arrival
# of each corner. A latency on a virtual clock would not, because OpenSTA
# takes one latency for both corners and the tree is about 1.4 times slower
# at WC than at BC.
proc count_port_delays_from_tree {} {
  set first ""
  set last ""
  foreach pin [all_registers -clock_pins] {
    set early [get_property $pin arrival_min_rise]
    set late [get_property $pin arrival_max_rise]
    if { ![string is double -strict $early] || ![string is double -strict $late] } {
      continue
    }
    if { $first == "" || $early < $first_arrival } {
      set first $pin
      set first_arrival $early
    }
    if { $last == "" || $late > $last_arrival } {
      set last $pin
      set last_arrival $late
    }
  }
  if { $first == "" } {
    error "no clock sink to count the port delays from"
  }

  set written [file join $::env(OBJECTS_DIR) port_delays_from_source.sdc]
  write_sdc -no_timestamp $written
  set stream [open $written]
  set delays [split [read $stream] "\n"]
  close $stream

  unset_input_delay [all_inputs]
  unset_output_delay [all_outputs]
  set count 0
  foreach line $delays {
    if { [regexp {^(set_input_delay .*) (\[get_ports .*\])$} $line -> command ports] } {
      eval [concat $command [list -reference_pin $first] $ports]
      incr count
    } elseif { [regexp {^(set_output_delay .*) (\[get_ports .*\])$} $line -> command ports] } {
      eval [concat $command [list -reference_pin $last] $ports]
      incr count
    }
  }
  puts [format "Port delays: %d counted from the tree, inputs from %s (%.1f ps),\
    outputs from %s (%.1f ps)" $count [get_full_name $first] $first_arrival \
    [get_full_name $last] $last_arrival]
}

# The CTS stage repairs hold before its POST hook runs, so the delays are
# moved right after the tree is built
rename clock_tree_synthesis tritoncts_clock_tree_synthesis
proc clock_tree_synthesis { args } {
  tritoncts_clock_tree_synthesis {*}$args
  estimate_parasitics -placement
  count_port_delays_from_tree
}
