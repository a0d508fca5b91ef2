# Bounds on the clock crossings, by the kind of wrapper, for the constraints of the whole build and of
# single units. The caller sets core_period, mac_period and mac_names.

# Every crossing between the core clock and a MAC clock passes a synchronizer, handshake or FIFO wrapper
# of the library, and each kind gets a bound of its own below. The clocks are not declared asynchronous,
# because set_clock_groups would take these paths out of timing together with their bounds. Hold is not
# checked where the clocks have no phase relation to check it against.
set stage_delay $core_period
set mark_delay 250

array set register_clock {}
foreach clock [all_clocks] {
  foreach cell [all_registers -clock $clock -cells] {
    set register_clock([get_full_name $cell]) [get_name $clock]
  }
}

proc instance_of {name} {
  return [string range $name 0 [expr {[string last . $name] - 1}]]
}

# cells of a list on one clock, and if instances are given, only those right below one of them
proc on_clock {cells clock_name {instances {}}} {
  global register_clock
  set found {}
  foreach cell $cells {
    set name [get_full_name $cell]
    if {![info exists register_clock($name)] || $register_clock($name) ne $clock_name} {
      continue
    }
    if {[dict size $instances] > 0 && ![dict exists $instances [instance_of $name]]} {
      continue
    }
    lappend found $cell
  }
  return $found
}

# wrappers found by the name of one of their synchronizers
proc wrappers {stage_cells sync_names} {
  set instances {}
  foreach cell $stage_cells {
    set name [get_full_name $cell]
    foreach sync_name $sync_names {
      if {[string match "*.$sync_name.meta_reg*" $name]} {
        dict set instances [instance_of [instance_of $name]] 1
      }
    }
  }
  return $instances
}

proc bound_crossing {delay from to} {
  if {[llength $from] > 0 && [llength $to] > 0} {
    set_max_delay $delay -ignore_clock_latency -from $from -to $to
    set_false_path -hold -from $from -to $to
  }
}

proc bound_both_ways {delay from to} {
  if {[llength $from] > 0 && [llength $to] > 0} {
    set_max_delay $delay -from $from -to $to
    set_min_delay [expr {-$delay}] -from $from -to $to
  }
}

set stage_cells [get_cells -quiet *.meta_reg*]
set hold_cells [get_cells -quiet *.hold_reg*]
set copy_cells [get_cells -quiet *.dst_data_reg*]
set word_cells [get_cells -quiet *.mem*]
set bundles [wrappers $stage_cells u_sync_req]
set fifos [wrappers $stage_cells {u_sync_wr_ptr u_sync_rd_ptr}]

foreach mac_name $mac_names {
  foreach {source target target_period} [list clk_core $mac_name $mac_period $mac_name clk_core $core_period] {
    set stages {}
    set marks {}
    foreach cell [on_clock $stage_cells $target] {
      if {[string match *.u_sync_mark.meta_reg* [get_full_name $cell]]} {
        lappend marks $cell
      } else {
        lappend stages $cell
      }
    }

    # A synchronizer takes a level, a toggle or one bit of a gray count. The bits of a gray count
    # must arrive with less skew than one source period, or the far side can see a value that was
    # never sent. The core period is the shorter one on every crossing, so it bounds them all.
    bound_crossing $stage_delay [get_clocks $source] $stages

    # A bundle is copied two target edges after its request toggle has passed the synchronizer, so
    # its words must arrive within about a target period.
    bound_crossing $target_period [on_clock $hold_cells $source $bundles] \
      [on_clock $copy_cells $target $bundles]

    # The read side of a FIFO takes a word two read edges after the write pointer has passed its
    # synchronizer, so the words must arrive within about a read period too.
    bound_crossing $target_period [on_clock $word_cells $source $fifos] [get_clocks $target]

    # The time loop takes the arrival of a replica's mark toggle as the marked MAC edge, so the delay
    # of this path less the skew of the two clock trees shifts the replica's time and every stamp
    # taken from it. It is bounded both ways at a quarter of the 1 ns error allowed to a replica.
    bound_both_ways $mark_delay [get_clocks $source] $marks
  }
}

# A reset synchronizer is set at once by its input and leaves reset through its own stages, so its
# input has no edge of the target clock to meet.
set reset_stage_cells [get_cells -quiet *.stage_reg*]
foreach mac_name $mac_names {
  foreach {source target} [list clk_core $mac_name $mac_name clk_core] {
    set stages [on_clock $reset_stage_cells $target]
    if {[llength $stages] > 0} {
      set_false_path -from [get_clocks $source] -to $stages
    }
  }
}

# mac_rst clears the drain request of its port reset at once. The request's next value is held at its
# reset value from the rise of mac_rst until the synchronized copy falls, three core edges after mac_rst,
# so the release of the clear has no core edge to meet. A port reset is found by the name of its
# synchronizer of the seen MAC reset, inside the switch or as the top of its own layout.
set port_resets {}
foreach cell [get_cells -quiet *u_sync_mac_rst_seen.meta_reg*] {
  dict set port_resets [instance_of [instance_of [get_full_name $cell]]] 1
}
set request_cells {}
foreach cell [get_cells -quiet *req_reg*] {
  set name [get_full_name $cell]
  set register [string range $name [expr {[string last . $name] + 1}] end]
  if {[dict exists $port_resets [instance_of $name]] && [string match req_reg* $register]} {
    lappend request_cells $cell
  }
}
if {[llength $request_cells] > 0} {
  foreach mac_name $mac_names {
    set_false_path -from [get_clocks $mac_name] -to $request_cells
  }
}
