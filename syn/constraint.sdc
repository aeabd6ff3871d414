set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]

# port budgets
# Each join between two partitions is given one arrival time. The driver's output must arrive
# by then and the receiver's input assumes it, so the two budgets add up to the period.
set join_arrival 1500
set early_arrival 600
set through_budget 1000
# earliest arrival at the fast corner, below the clock-to-output delay of any flop
set hold_arrival 20

# Joins that arrive early, as module and ports, where * is every module. Both ends of each
# join are listed. Each starts at a flop or RAM, and its receiver has a long path from it,
# often on to an output within the same cycle.
set early_ports {
  *            {job_kill}
  hw_chk_rd    {bt_valid bt_tag rq_discard}
  hw_chk_pack  {pk_credit_ok pk_rot_busy}
  hw_chk_walk  {bt_valid bt_tag pk_credit_ok pk_rot_busy inf_idle rq_discard}
  hw_dec_patch {patch_valid_s2 patch_shift_s2 patch_entries_s2}
  hw_dec_merge {patch_valid_s2 patch_shift_s2 patch_entries_s2}
}

# Joins with a later earliest arrival, as module, ports and arrival. Each is written straight
# into RAMs by its receiver, and a delay at its driver is built once for every receiver.
set hold_ports {
  *             {rd_data}                                          80
  hw_dec_check  {push_data push_count push_row push_slot push_eoj} 80
  hw_dec_queue  {in_data}                                          80
  hw_hdr_unpack {wr_en wr_addr wr_data}                            80
  hw_hdr_rbuf   {wr_en wr_addr wr_data}                            80
}

if {[info exists ::env(DESIGN_NAME)]} {
  set module $::env(DESIGN_NAME)
} else {
  set module $::env(TOP)
}
set early_names {}
foreach {owner names} $early_ports {
  if {$owner eq "*" || $owner eq $module} {
    lappend early_names {*}$names
  }
}

# bus bits go by the name of their bus
proc split_ports {ports} {
  global early_names
  set ordinary {}
  set early {}
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_name $port] {} name
    if {[lsearch -exact $early_names $name] >= 0} {
      lappend early $port
    } else {
      lappend ordinary $port
    }
  }
  return [list $ordinary $early]
}
lassign [split_ports [all_inputs -no_clocks]] inputs early_inputs
lassign [split_ports [all_outputs]] outputs early_outputs

# The budgets are taken from the clock as it arrives at this block's registers, as between
# two blocks on one balanced clock tree. Before the clock tree is built that arrival is zero.
set reference [lindex [all_registers -clock_pins] 0]
if {$reference eq ""} {
  set reference_args {}
} else {
  set reference_args [list -reference_pin $reference]
}

proc set_input_budget {ports arrival} {
  global hold_arrival reference_args
  if {[llength $ports] > 0} {
    set_input_delay -clock clk -max $arrival {*}$reference_args $ports
    set_input_delay -clock clk -min $hold_arrival {*}$reference_args $ports
  }
}

proc set_output_budget {ports arrival} {
  global clk_period hold_arrival reference_args
  if {[llength $ports] > 0} {
    set_output_delay -clock clk -max [expr {$clk_period - $arrival}] {*}$reference_args $ports
    set_output_delay -clock clk -min [expr {-$hold_arrival}] {*}$reference_args $ports
  }
}

set_input_budget $inputs $join_arrival
set_input_budget $early_inputs $early_arrival
set_output_budget $outputs $join_arrival
set_output_budget $early_outputs $early_arrival

set hold_arrivals [dict create]
foreach {owner names arrival} $hold_ports {
  if {$owner eq "*" || $owner eq $module} {
    foreach name $names {
      dict set hold_arrivals $name $arrival
    }
  }
}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  regsub {\[[0-9]+\]$} [get_name $port] {} name
  if {[dict exists $hold_arrivals $name]} {
    set arrival [dict get $hold_arrivals $name]
    if {[get_property $port direction] eq "input"} {
      set_input_delay -clock clk -min $arrival {*}$reference_args $port
    } else {
      set_output_delay -clock clk -min [expr {-$arrival}] {*}$reference_args $port
    }
  }
}

# A path from an ordinary input to an ordinary output has no share of the period left. It is
# given through_budget here, and its whole chain is timed in the full-design synthesis. OpenSTA
# adds both port delays to a path delay limit, and together they make up one period.
if {[llength $inputs] > 0 && [llength $outputs] > 0} {
  set_max_delay [expr {$clk_period + $through_budget}] -from $inputs -to $outputs
}

# port loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 5.0 [all_outputs]
