# Arberth-ME timing constraints for the top and for every layout unit, times in ps

set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Boundary budget
# The maximum delays give 40 % of the period to the other side of a port: the
# neighbouring unit's clock-to-output and logic up to its port plus the top
# level wire for an input, and the wire plus the neighbour's logic and setup
# for an output. The minimum input delay is the neighbour's fastest
# clock-to-output, and the minimum output delay of zero allows a neighbour
# that captures with no logic in front of its flop. Both sides of a boundary
# assume 60 % for themselves, so a path that uses its full share in both
# units can still fail when the top is assembled.
set io_max_delay [expr {0.4 * $clock_period}]
set io_min_input_delay 20
set io_min_output_delay 0

# Every port is timed from the clock as it reaches the units' flops, because
# the units' neighbours and the block's external drivers and receivers are
# all clocked at that insertion delay. A unit's ports are timed from the clock
# pin of one of its own flops, so the delays move with its tree at each
# corner. Timed from the ideal clock, every input would need about 180 ps of
# hold buffers at the slow corner. The reference is a standard-cell flop,
# never a macro, because a macro's clock pin sits at the end of a long branch
# of the tree and its insertion delay would be charged to every port.
#
# The ports of ame_top are timed from io_clock, the virtual clock of the
# block's external drivers and receivers, whose latency is the units'
# insertion delay: zero here, where every flop of the block is clocked at the
# ideal edge, and the middle of the units' clock trees at each corner in make
# sta-top (syn/sta_top.tcl). Clocking those external flops at the units'
# insertion delay is an integration requirement of the block
# (doc/physical_design.rst).
set top [expr {[current_design] eq "ame_top"}]
set reference {}
if {$top} {
  create_clock -name io_clock -period $clock_period
  set port_clock io_clock
} else {
  set port_clock core_clock
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![string match fakeram* [get_property [get_cells -of_objects $pin] ref_name]]} {
      set reference [list -reference_pin $pin]
      break
    }
  }
}

# Inputs and outputs
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max $io_max_delay -clock $port_clock {*}$reference $data_inputs
set_input_delay -min $io_min_input_delay -clock $port_clock {*}$reference $data_inputs
set_output_delay -max $io_max_delay -clock $port_clock {*}$reference [all_outputs]
set_output_delay -min $io_min_output_delay -clock $port_clock {*}$reference [all_outputs]

# Registered neighbours
# An input listed here is driven by a flop of the neighbouring unit through at
# most two gates of its own and a 2:1 select in the glue, so its budget is 15 %
# of the period (clock-to-output, those gates and the wire) rather than 40 %.
# The top-of-book select comes from the match engine's held messages
# (msg_q of the front stage and req_q of the control unit) through the
# opposite-side inversion and the front's select. The level request comes
# from the head register of the match engine's level channel. The sweep's
# self-trade groups are the control unit's stp_group_q, wired to every engine.
# The order unit reads the sweep's remaining quantity straight from the fill
# datapath's remaining_q, and its last fill price from level_price_q or the
# sweep's answer_last_fill_q through the select of the fill cycle, since the
# sweep no longer forms its answer from the datapath's next values. The order
# map's and the order store's requests are the request registers (req_q and
# valid_q) of the map and store channels in ame_match_share, wired straight to
# the two units. The replace unit takes the level key of the order being
# replaced straight from the unlink unit's level_rec_q. The uncross's head
# units take the levels of both sides straight from the fill unit's level
# registers, the current level through the gate that drops a gone level and
# its working tail through the select of a posted refresh to the tail, and the
# write-back from its flush_q. The fill unit takes each head and its hidden
# quantity straight from the head units' entry registers.
set registered_inputs {
  ame_level_summary {tob_instr_i* tob_side_i*}
  ame_level_entry {req_i*}
  ame_match_sweep {stp_group_i*}
  ame_match_uncross_heads {flush_i level_valid_i* level_rec_i* level_tail_i* next_valid_i*
    next_ok_i* next_rec_i* after_valid_i* after_ok_i* after_rec_i*}
  ame_match_uncross_fill {head_i* head_hidden_i*}
  ame_match_order {sweep_rsp_i[110:79] sweep_rsp_i[77:46]}
  ame_match_replace {unlink_key_i*}
  ame_order_map {req_valid_i req_i*}
  ame_order_store {req_valid_i req_i*}
}
if {[dict exists $registered_inputs [current_design]]} {
  set ports [get_ports [dict get $registered_inputs [current_design]]]
  set_input_delay -max [expr {0.15 * $clock_period}] -clock core_clock {*}$reference $ports
}

# Order store answer to the sweep's next request
# This path has a register only at its two ends. The order store answers from
# its response register (s2_rsp_q), the store channel of ame_match_share
# passes the answer through its 2:1 capture select, ame_match_sweep compares
# the handles and decides its next read, and the channel's request register
# (req_q) takes that through the select of the five engines. With 40 % of the
# period left to the neighbour at each port the sweep had 500 ps for its
# 1,298 ps of logic, so these ports get their share of the period from the
# measured delays instead. Each boundary has an arrival time, the driver's worst delay
# to it plus a wire margin. The consumer takes it as the input delay and the
# driver the rest of the period as the output delay, so the two always add up
# to the period. The order store, share and level stream delays are those of
# make synth-unit (syn/port_delays.tcl). The sweep's are from its routed layout
# at the slow corner, because they came out 60 to 172 ps longer there than in
# its netlist.
set wire_margin 100
set path_arrival [dict create]

# Order store clock to rsp_o 103.7 ps and to rsp_valid_o 89.1 ps
dict set path_arrival response [expr {103.7 + $wire_margin}]
dict set path_arrival response_valid [expr {89.1 + $wire_margin}]

# Share store_rsp_i to store_rsp_o 52.1 ps and clock to store_rsp_o 278.7 ps,
# store_rsp_valid_i to store_got_o 156.0 ps and clock to store_got_o 377.9 ps,
# clock to store_pending_o 92.2 ps
dict set path_arrival capture [expr {max([dict get $path_arrival response] + 52.1, 278.7) + $wire_margin}]
dict set path_arrival got [expr {max([dict get $path_arrival response_valid] + 156.0, 377.9) + $wire_margin}]
dict set path_arrival pending [expr {92.2 + $wire_margin}]

# Level stream clock to walk_o 551.3 ps
dict set path_arrival walk [expr {551.3 + $wire_margin}]

# Sweep store_rsp_i to store_req_o 1297.7 ps, store_got_i 1194.4 ps,
# store_pending_i 779.0 ps, walk_i 1101.1 ps and its own flops 1503.8 ps, in
# its layout. The store_push_o and store_capture_o paths are shorter and
# share this time.
dict set path_arrival request [expr {max([dict get $path_arrival capture] + 1297.7,
  [dict get $path_arrival got] + 1194.4, [dict get $path_arrival pending] + 779.0,
  [dict get $path_arrival walk] + 1101.1, 1503.8) + $wire_margin}]

# Share path_store_push_i[0] to store_push_o 75.4 ps, which the bulk cancel's
# response tracker in ame_match_unlink counts. The bulk cancel also takes the
# order store's answer straight from the store, without the share's capture
# select, so its store_rsp_raw_i has the store's own arrival.
dict set path_arrival push [expr {[dict get $path_arrival request] + 75.4 + $wire_margin}]

# Walked summary word to the leaf read
# The level stream searches the summary word of each walked side, which
# ame_level_summary selects from its array with the walk's pair register, and
# sends the leaf key on to ame_level_leaf. With 40 % of the period at each of
# its ports the stream had 500 ps for its 527.9 ps from summary_i to
# leaf_key_o in its layout. The summary's select took 558.2 ps in its
# netlist, and it gets 250 ps beyond that for the wire and its own growth in
# layout, because the 128-way select spans its whole array. The stream keeps
# the leaf's 40 % budget at leaf_key_o.
dict set path_arrival walk_summary [expr {558.2 + 250.0}]

# The sweep is engine 0, so its request is the top slice of path_store_req_i.
set path_ports {
  ame_order_store {
    rsp_o* {output response}
    rsp_valid_o {output response_valid}
  }
  ame_match_share {
    store_rsp_i* {input response}
    store_rsp_valid_i {input response_valid}
    store_rsp_o* {output capture}
    store_got_o* {output got}
    store_pending_o* {output pending}
    path_store_req_i[509:408] {input request}
    path_store_push_i[0] {input request}
    path_store_capture_i[1:0] {input request}
    store_push_o {output push}
  }
  ame_match_sweep {
    store_rsp_i* {input capture}
    store_got_i* {input got}
    store_pending_i* {input pending}
    walk_i* {input walk}
    store_req_o* {output request}
    store_push_o {output request}
    store_capture_o* {output request}
  }
  ame_match_unlink {
    store_push_i {input push}
    store_rsp_raw_i* {input response}
    store_rsp_valid_i {input response_valid}
  }
  ame_level_stream {
    walk_o* {output walk}
    summary_i* {input walk_summary}
  }
  ame_level_summary {
    walk_summary_o* {output walk_summary}
  }
}
if {[dict exists $path_ports [current_design]]} {
  dict for {pattern boundary} [dict get $path_ports [current_design]] {
    lassign $boundary direction name
    set arrival [dict get $path_arrival $name]
    set ports [get_ports $pattern]
    if {$direction eq "input"} {
      set_input_delay -max $arrival -clock core_clock {*}$reference $ports
    } else {
      set_output_delay -max [expr {$clock_period - $arrival}] -clock core_clock {*}$reference $ports
    }
  }
}

# Reset
if {$top} {
  # rst_ni only reaches the asynchronous inputs of the two synchronizer flops,
  # which assert at any time and release on the clock inside the block.
  set_false_path -from [get_ports rst_ni]
} else {
  # In a unit rst_ni is the synchronizer's output, released on the clock, so
  # its recovery and removal checks are timed with the data budget.
  set reset [get_ports rst_ni]
  set_input_delay -max $io_max_delay -clock core_clock {*}$reference $reset
  set_input_delay -min $io_min_input_delay -clock core_clock {*}$reference $reset
}
