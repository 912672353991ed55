# Timing of the whole block from the glue netlist and the units' timing models
#
# Run by syn/sta_top.py in OpenSTA with the environment it sets. The report
# has one line per figure, which the script reads back.

set report [open $env(STA_REPORT) w]
set margin $env(STA_WIRE_MARGIN)

# Libraries and models
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $env(STA_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
set units {}
foreach {unit wc_model bc_model} $env(STA_MODELS) {
  read_liberty -corner WC $wc_model
  read_liberty -corner BC $bc_model
  lappend units $unit
}

read_verilog $env(STA_NETLIST)
link_design ame_top
read_sdc $env(STA_SDC)

# The clock is propagated so that each model keeps its own tree's insertion
# delay. With an ideal clock OpenSTA backs that delay out of every model arc,
# which took about 90 ps off each unit's launch and put it on its capture.
# The top has no tree of its own, so this assumes a top-level tree balanced
# to the units' clock pins.
set_propagated_clock [get_clocks core_clock]

# Block ports
# The block's external drivers and receivers are clocked at the units' clock
# insertion delay, as every unit's own port delays assume (an integration
# requirement, doc/physical_design.rst). The SDC times the top's data ports
# from the virtual clock io_clock, and its latency at each corner is the
# middle of the clock tree paths of the units on those ports, from their
# models (STA_CLOCK_TREES, unit, corner, earliest and latest in ps).
set data_ports [concat [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]] [all_outputs]]

# Every data port must have its minimum and maximum delays from io_clock and
# from no other clock or pin, as the SDC writes them back.
set written [file join [file dirname $env(STA_REPORT)] top_ports.sdc]
write_sdc -no_timestamp $written
set kinds [dict create]
set clocks [dict create]
set stream [open $written]
foreach line [split [read $stream] \n] {
  if {[regexp {^set_(?:in|out)put_delay \S+ -clock \[get_clocks \{(\S+)\}\] (.*)\[get_ports \{(.+)\}\]$} \
         $line -> clock options port]} {
    set both [expr {![string match "*-min *" $options] && ![string match "*-max *" $options]}]
    foreach min_max {min max} {
      if {$both || [string match "*-$min_max *" $options]} {
        dict lappend kinds $port $min_max
      }
    }
    dict lappend clocks $port [expr {[string match *-reference_pin* $options] ? "a pin" : $clock}]
  }
}
close $stream
set wrong {}
foreach port $data_ports {
  set name [get_full_name $port]
  set kind [expr {[dict exists $kinds $name] ? [lsort -unique [dict get $kinds $name]] : {}}]
  set from [expr {[dict exists $clocks $name] ? [lsort -unique [dict get $clocks $name]] : {}}]
  if {$kind ne {max min} || $from ne {io_clock}} {
    lappend wrong "$name from [expr {$from eq {} ? "nothing" : [join $from { and }]}]"
  }
}
puts $report "port clock [llength $data_ports] wrong [llength $wrong] [join [lrange $wrong 0 2] {, }]"

# Units on the nets of the data ports, and their clock trees
set port_units {}
foreach net [get_nets -quiet [lmap port $data_ports {get_full_name $port}]] {
  foreach pin [get_pins -quiet -of_objects $net] {
    set name [get_property [get_cells -of_objects $pin] ref_name]
    if {[string match ame_* $name]} {
      lappend port_units $name
    }
  }
}
set port_units [lsort -unique $port_units]
set trees [dict create]
foreach {unit corner earliest latest} $env(STA_CLOCK_TREES) {
  dict set trees $unit $corner [list $earliest $latest]
}

# Earliest and latest clock tree path of a set of units at a corner, and the
# units whose model gives no tree
proc tree_bounds {units corner} {
  global trees
  set bounds {}
  set missing {}
  foreach unit [lsort -unique $units] {
    if {[dict exists $trees $unit $corner]} {
      lappend bounds {*}[dict get $trees $unit $corner]
    } else {
      lappend missing $unit
    }
  }
  set bounds [lsort -real $bounds]
  return [list [lindex $bounds 0] [lindex $bounds end] $missing]
}

proc io_latency {corner} {
  global port_units
  lassign [tree_bounds $port_units $corner] earliest latest missing
  if {$missing ne {} || $earliest eq {}} {
    return none
  }
  return [format %.1f [expr {($earliest + $latest) / 2.0}]]
}

# Glue flip-flops
# In a top-level clock tree the glue's flops are leaves balanced with the
# units' flops, so they are clocked at the units' insertion delay, not at the
# root. The reset synchronizer's flops are clocked at the latest tree of the
# units on its output, because each unit's layout checked removal on rst_ni
# against its own clock and needs the release no earlier than that (an
# integration requirement, doc/physical_design.rst). Every other glue flop is
# clocked at the middle of the trees of the units around it, as io_clock is.
proc is_unit {cell} {
  string match ame_* [get_property $cell ref_name]
}

set glue_flops [dict create]
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {![is_unit $cell]} {
    dict set glue_flops [get_full_name $cell] $pin
  }
}

# Pins of units and glue flops that a pin reaches through glue gates, forward
# to the loads or back to the drivers. A unit without a model is a black box
# whose pins have no direction, so those count on either side.
proc glue_cone {start way} {
  global glue_flops
  set found {}
  set seen [dict create]
  set queue $start
  while {$queue ne {}} {
    set queue [lassign $queue pin]
    set net [get_nets -quiet -of_objects $pin]
    if {$net in {{} NULL}} {
      continue
    }
    set near [expr {$way eq "forward" ? "output" : "input"}]
    foreach next [get_pins -quiet -of_objects $net -filter "direction != $near"] {
      set name [get_full_name $next]
      if {[dict exists $seen $name]} {
        continue
      }
      dict set seen $name 1
      set cell [get_cells -of_objects $next]
      if {[is_unit $cell] || [dict exists $glue_flops [get_full_name $cell]]} {
        lappend found $next
      } else {
        lappend queue {*}[get_pins -quiet -of_objects $cell -filter "direction == $near"]
      }
    }
  }
  return $found
}

proc unit_names {pins} {
  set units {}
  foreach pin $pins {
    set cell [get_cells -of_objects $pin]
    if {[is_unit $cell]} {
      lappend units [get_property $cell ref_name]
    }
  }
  return [lsort -unique $units]
}

# The synchronizer is the glue flops on rst_ni, and its loads are the pins
# they reach outside themselves.
set synchronizer {}
foreach pin [get_pins -quiet -of_objects [get_nets -quiet rst_ni]] {
  set name [get_full_name [get_cells -of_objects $pin]]
  if {[dict exists $glue_flops $name] && $name ni $synchronizer} {
    lappend synchronizer $name
  }
}
set synchronizer_cells [lmap name $synchronizer {get_cells -of_objects [dict get $glue_flops $name]}]
set reset_loads {}
foreach cell $synchronizer_cells {
  foreach pin [glue_cone [get_pins -of_objects $cell -filter "direction == output"] forward] {
    if {[get_full_name [get_cells -of_objects $pin]] ni $synchronizer} {
      lappend reset_loads $pin
    }
  }
}
set reset_units [unit_names $reset_loads]
puts $report "reset synchronizer [llength $synchronizer] loads [llength $reset_loads]\
  units [llength $reset_units]"

# Units around every other glue flop
set flop_units [dict create]
dict for {name clock_pin} $glue_flops {
  if {$name in $synchronizer} {
    continue
  }
  set cell [get_cells -of_objects $clock_pin]
  set around {}
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[get_full_name $pin] ne [get_full_name $clock_pin]} {
      lappend around {*}[glue_cone $pin back]
    }
  }
  lappend around {*}[glue_cone [get_pins -of_objects $cell -filter "direction == output"] forward]
  dict set flop_units $name [unit_names $around]
}

# Clock latency of every glue flop at a corner, one report line each. A
# flop without a latency at this corner must not keep that of the last one.
proc set_glue_latency {pin latency} {
  if {$latency eq "none"} {
    unset_clock_latency $pin
  } else {
    set_clock_latency $latency $pin
  }
}

proc clock_glue_flops {corner} {
  global glue_flops synchronizer reset_units flop_units report
  lassign [tree_bounds $reset_units $corner] earliest latest missing
  set latency [expr {$latest eq {} ? "none" : [format %.1f $latest]}]
  foreach name $synchronizer {
    set_glue_latency [dict get $glue_flops $name] $latency
  }
  puts $report "reset latency $corner $latency missing [llength $missing] [join [lrange $missing 0 2] ,]"
  dict for {name units} $flop_units {
    lassign [tree_bounds $units $corner] earliest latest missing
    set latency none
    if {$earliest ne {}} {
      set latency [format %.1f [expr {($earliest + $latest) / 2.0}]]
    }
    set_glue_latency [dict get $glue_flops $name] $latency
    puts $report "glue latency $corner $name $latency missing [llength $missing]\
      units [join $units ,]"
  }
}

# Wire margin
# Every top-level net that touches a unit pin gets the margin from its
# driver to each load, for setup only, because a longer wire helps hold. A
# path from one unit through glue gates to another therefore has two
# margins, one on each side of the glue. The clock net has no margin, as the
# models hold each unit's own tree.
proc add_margin {from to} {
  global margin arcs
  foreach corner {WC BC} {
    set_assigned_delay -net -max -scene $corner -from $from -to $to $margin
  }
  incr arcs
}

set modelled [dict create]
set arcs 0
foreach cell [get_cells -quiet -filter "ref_name =~ ame_*"] {
  if {[get_property $cell ref_name] in $units} {
    dict set modelled [get_full_name $cell] [get_property $cell ref_name]
  }
}
dict for {name unit} $modelled {
  foreach pin [get_pins -of_objects [get_cells $name]] {
    if {[get_property $pin lib_pin_name] eq "clk_i"} {
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    if {$net in {{} NULL}} {
      continue
    }
    if {[get_property $pin direction] eq "input"} {
      foreach driver [concat [get_pins -quiet -of_objects $net -filter "direction == output"] \
                        [get_ports -quiet -of_objects $net -filter "direction == input"]] {
        add_margin $driver $pin
      }
    } else {
      foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
        if {![dict exists $modelled [get_full_name [get_cells -of_objects $load]]]} {
          add_margin $pin $load
        }
      }
      foreach load [get_ports -quiet -of_objects $net -filter "direction == output"] {
        add_margin $pin $load
      }
    }
  }
}
puts $report "margin arcs $arcs"

# Model inputs that the glue leaves open
# A layout of other RTL can have an input that the glue does not connect,
# and OpenSTA times nothing into an open pin without a word. The models list
# the supply pins as plain inputs, so those are left out.
set open {}
dict for {name unit} $modelled {
  foreach pin [get_pins -of_objects [get_cells $name] -filter "direction == input"] {
    if {[get_property $pin lib_pin_name] ni {VDD VSS}
        && [get_nets -quiet -of_objects $pin] in {{} NULL}} {
      lappend open [get_full_name $pin]
    }
  }
}
puts $report "open inputs [llength $open] [join [lrange $open 0 2] {, }]"

proc ps {seconds} {
  format %.1f [sta::time_sta_ui $seconds]
}

# Units along a path, in order, each named once per visit. The glue is
# flat, so a pin name holds its cell's name before the one slash.
proc path_units {pins} {
  global modelled
  set chain {}
  foreach pin [lreverse $pins] {
    set cell [file dirname [get_full_name $pin]]
    if {[dict exists $modelled $cell] && [lindex $chain end] ne $cell} {
      lappend chain $cell
    }
  }
  return $chain
}

# A path launched by a flop or a unit starts at the clock port, so it is
# named by the clock pin that follows.
proc describe {end} {
  set pins [[$end path] pins]
  set start [lindex $pins end]
  if {[get_full_name $start] eq "clk_i" && [llength $pins] > 1} {
    set start [lindex $pins end-1]
  }
  set chain [lmap name [path_units $pins] {dict get $::modelled $name}]
  return "from [get_full_name $start] to [get_full_name [lindex $pins 0]] units [join $chain >]"
}

# Named paths
# The level walk runs from the stream's request register through the
# sweep's pop of the walk output back to the stream's walk limit. The link
# loop runs from the order store's response register through the share's
# capture select and the sweep's next read back to the share's request
# register.
proc unit_pins {unit pattern} {
  get_pins -quiet -of_objects [get_cells -quiet -filter "ref_name == $unit"] \
    -filter "lib_pin_name =~ $pattern"
}

set named [dict create \
  level_walk [list -from [unit_pins ame_level_stream clk_i] \
    -through [unit_pins ame_match_sweep walk_ready_o*] \
    -to [unit_pins ame_level_stream walk_ready_i*]] \
  port_enabled [list -through [unit_pins ame_sequencer port_enabled_o*]] \
  link_loop [list -from [unit_pins ame_order_store clk_i] \
    -through [unit_pins ame_match_share store_rsp_o*] \
    -through [unit_pins ame_match_sweep store_req_o*] \
    -to [unit_pins ame_match_share path_store_req_i*]]]

# Each corner in turn, because the io_clock latency of a corner holds for
# the figures of that corner only. A search frees the path ends of the one
# before, so each path is described as soon as it is found.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set across {}
foreach corner {WC BC} {
  set latency [io_latency $corner]
  if {$latency ne "none" && [get_clocks -quiet io_clock] ne {}} {
    set_clock_latency $latency [get_clocks io_clock]
  }
  puts $report "io latency $corner $latency units [join $port_units ,]"
  clock_glue_flops $corner

  # Worst slack
  set scene [sta::find_scene $corner]
  puts $report "$corner setup [ps [sta::worst_slack_scene $scene max]]"
  puts $report "$corner hold [ps [sta::worst_slack_scene $scene min]]"

  # Hold from the block's inputs and to its outputs
  foreach {side options} [list inputs [list -from $data_inputs] outputs [list -to [all_outputs]]] {
    set ends [find_timing_paths -path_delay min -scenes $corner -sort_by_slack {*}$options]
    if {$ends eq {}} {
      puts $report "port hold $side $corner none"
    } else {
      set end [lindex $ends 0]
      puts $report "port hold $side $corner [ps [$end slack]] [describe $end]"
    }
  }

  # Recovery and removal of every load of the synchronizer
  foreach {check delay} {recovery max removal min} {
    set ends {}
    if {$reset_loads ne {}} {
      set ends [find_timing_paths -path_delay $delay -scenes $corner -from $synchronizer_cells \
                  -to $reset_loads -group_path_count [llength $reset_loads] -endpoint_path_count 1 \
                  -sort_by_slack]
    }
    set timed [lsort -unique [lmap end $ends {get_full_name [$end pin]}]]
    set untimed {}
    foreach pin $reset_loads {
      if {[get_full_name $pin] ni $timed} {
        lappend untimed [get_full_name $pin]
      }
    }
    set line "reset $check $corner"
    if {$ends eq {}} {
      append line " none"
    } else {
      append line " [ps [[lindex $ends 0] slack]]"
    }
    append line " timed [llength $timed] of [llength $reset_loads]"
    append line " untimed [expr {$untimed eq {} ? "-" : [join [lrange $untimed 0 2] ,]}]"
    if {$ends ne {}} {
      append line " [describe [lindex $ends 0]]"
    }
    puts $report $line
  }

  # Named paths
  dict for {name options} $named {
    set ends {}
    if {{} ni $options} {
      set ends [find_timing_paths -path_delay max -scenes $corner {*}$options]
    }
    if {$ends eq {}} {
      puts $report "path $name $corner setup none"
    } else {
      set end [lindex $ends 0]
      puts $report "path $name $corner setup [ps [$end slack]] [describe $end]"
    }
  }

  # Worst paths across units
  foreach end [find_timing_paths -path_delay max -scenes $corner -group_path_count 200 \
                 -endpoint_path_count 1 -sort_by_slack] {
    if {[path_units [[$end path] pins]] ne {}} {
      lappend across [list [sta::time_sta_ui [$end slack]] $corner [describe $end]]
    }
  }
}
set rank 0
foreach entry [lrange [lsort -real -index 0 $across] 0 9] {
  lassign $entry slack corner text
  puts $report "worst [incr rank] $corner [format %.1f $slack] $text"
}

close $report
