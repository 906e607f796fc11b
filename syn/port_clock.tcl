# Port delays relative to the clock of the register behind each port

# After clock tree synthesis our registers see the clock one insertion delay
# late, while a port delay counts from the ideal edge. An input bit that feeds
# a register straight would then need the whole insertion delay in hold
# buffers, and an output would lose it from its setup budget. The register on
# the other side of a port sits on the same top-level tree, so we time each
# port from the clock pin of the register on our side of it: the register
# that an input reaches first, and the register that launches an output.
# Ports between two ports keep the ideal edge. Before clock tree synthesis
# the clocks are ideal and nothing changes.

proc lmb_port_register_clock {path_ends which} {
  if {[llength $path_ends] == 0} {
    return {}
  }
  set pin [get_property [lindex $path_ends 0] $which]
  if {[$pin is_top_level_port]} {
    return {}
  }
  return [get_pins -quiet -of_objects [$pin instance] -filter "is_clock==1"]
}

proc lmb_port_delays {port direction} {
  foreach delay {min max} {
    if {$direction eq "input"} {
      set ends [find_timing_paths -from $port -path_delay $delay \
        -group_path_count 1 -endpoint_path_count 1]
      set clock_pin [lmb_port_register_clock $ends endpoint]
    } else {
      set ends [find_timing_paths -to $port -path_delay $delay \
        -group_path_count 1 -endpoint_path_count 1]
      set clock_pin [lmb_port_register_clock $ends startpoint]
    }
    if {[llength $clock_pin] == 0} {
      continue
    }
    set path_end [lindex $ends 0]
    set clock [get_property $path_end endpoint_clock]
    set value [expr {$delay eq "min" ? 0 : \
      $::lmb_port_fraction_max * [get_property $clock period]}]
    if {$direction eq "input"} {
      set_input_delay -$delay -clock $clock -reference_pin [lindex $clock_pin 0] $value $port
    } else {
      set_output_delay -$delay -clock $clock -reference_pin [lindex $clock_pin 0] $value $port
    }
  }
}

set ::lmb_port_fraction_max 0.3
set lmb_port_start [clock seconds]
foreach port [all_inputs -no_clocks] {
  lmb_port_delays $port input
}
foreach port [all_outputs] {
  lmb_port_delays $port output
}
puts "Port delays set from register clock pins in [expr {[clock seconds] - $lmb_port_start}] s"
