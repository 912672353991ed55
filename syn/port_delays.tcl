# Worst delays at the ports of a unit, for the port budgets of syn/constraint.sdc
#
# Run in openroad with ODB, SDC and PORTS set, on the netlist of make
# synth-unit, or with SPEF also set on a routed layout (6_final.odb and
# 6_final.spef). PORTS is a list of port patterns. Every port budget is
# replaced by zero at the unit's reference flop, so each figure is the unit's
# own part of the period: clock to output, input to output, and input to the
# setup of the capturing flop or macro pin, which is the period less the slack.

source [file join [file dirname [info script]] read_unit.tcl]
if {[info exists env(SPEF)]} {
  read_spef $env(SPEF)
  set_propagated_clock [all_clocks]
} else {
  repair_design
}

# Reference flop, chosen as in the SDC
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match fakeram* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference [list -reference_pin $pin]
    break
  }
}
set period [sta::time_sta_ui [[lindex [all_clocks] 0] period]]
set_input_delay 0 -clock core_clock {*}$reference \
  [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_output_delay 0 -clock core_clock {*}$reference [all_outputs]

# Worst path of one kind, or none
proc worst {label args} {
  global period
  set ends [find_timing_paths -path_delay max -group_path_count 1 {*}$args]
  if {$ends eq {}} {
    puts [format "%-50s none" $label]
    return
  }
  set end [lindex $ends 0]
  set pins [[$end path] pins]
  set start [lindex $pins end]
  if {[get_full_name $start] eq "clk_i"} {
    foreach pin [lreverse $pins] {
      if {[get_property $pin is_register_clock]} {
        set start $pin
        break
      }
    }
  }
  puts [format "%-50s %7.1f ps from %s to %s" $label \
    [expr {$period - [sta::time_sta_ui [$end slack]]}] [get_full_name $start] \
    [get_full_name [lindex $pins 0]]]
}

# Ports by direction
set inputs {}
set outputs {}
foreach pattern $env(PORTS) {
  if {[get_property [lindex [get_ports $pattern] 0] direction] eq "input"} {
    lappend inputs $pattern
  } else {
    lappend outputs $pattern
  }
}

foreach pattern $outputs {
  worst "$pattern clock to output" -from [all_registers -clock_pins] -to [get_ports $pattern]
}
foreach pattern $inputs {
  worst "$pattern to a register" -from [get_ports $pattern] -to [all_registers -data_pins]
  foreach output $outputs {
    worst "$pattern to $output" -from [get_ports $pattern] -to [get_ports $output]
  }
}
