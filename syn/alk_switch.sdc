# times in ps, the unit of the ASAP7 cell libraries
set core_period 1875
set mac_period 6400
set io_share 0.2

create_clock -name clk_core -period $core_period [get_ports clk_core]

set num_ports [llength [get_ports {mac_clk[*]}]]
set mac_names {}
for {set p 0} {$p < $num_ports} {incr p} {
  create_clock -name mac_clk_$p -period $mac_period [get_ports "mac_clk\[$p\]"]
  lappend mac_names mac_clk_$p
}

# ports of MAC domain p are the p-th slice of each bus
proc port_slice {bus p num_ports} {
  set bits [get_ports "${bus}\[*\]"]
  set width [expr {[llength $bits] / $num_ports}]
  set names {}
  for {set b [expr {$p * $width}]} {$b < ($p + 1) * $width} {incr b} {
    lappend names "${bus}\[$b\]"
  }
  return [get_ports $names]
}

set mac_inputs {mac_rst s_rx_tvalid s_rx_tdata s_rx_tkeep s_rx_tlast s_rx_tuser m_txe_tready m_txp_tready}
set mac_outputs {s_rx_tready m_txe_tvalid m_txe_tdata m_txe_tkeep m_txe_tlast
                 m_txp_tvalid m_txp_tdata m_txp_tkeep m_txp_tlast tx_hold pfc_req}

set mac_delay [expr {$io_share * $mac_period}]
for {set p 0} {$p < $num_ports} {incr p} {
  foreach bus $mac_inputs {
    set_input_delay -max $mac_delay -clock mac_clk_$p [port_slice $bus $p $num_ports]
    set_input_delay -min 0 -clock mac_clk_$p [port_slice $bus $p $num_ports]
  }
  foreach bus $mac_outputs {
    set_output_delay -max $mac_delay -clock mac_clk_$p [port_slice $bus $p $num_ports]
    set_output_delay -min 0 -clock mac_clk_$p [port_slice $bus $p $num_ports]
  }
}

# management, reset, interrupt and pps are in the core domain
set core_delay [expr {$io_share * $core_period}]
set core_inputs {rst_core s_axil_awvalid s_axil_awaddr s_axil_awprot s_axil_wvalid s_axil_wdata
                 s_axil_wstrb s_axil_bready s_axil_arvalid s_axil_araddr s_axil_arprot s_axil_rready}
set core_outputs {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp s_axil_arready
                  s_axil_rvalid s_axil_rdata s_axil_rresp irq pps}
set_input_delay -max $core_delay -clock clk_core [get_ports $core_inputs]
set_input_delay -min 0 -clock clk_core [get_ports $core_inputs]
set_output_delay -max $core_delay -clock clk_core [get_ports $core_outputs]
set_output_delay -min 0 -clock clk_core [get_ports $core_outputs]

# crossings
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
# so the release of the clear has no core edge to meet.
set request_cells [get_cells -quiet *.u_port_reset.req_reg*]
foreach mac_name $mac_names {
  if {[llength $request_cells] > 0} {
    set_false_path -from [get_clocks $mac_name] -to $request_cells
  }
}

# wide nets are buffered in synthesis already, so its timing is close to the layout's
set_max_fanout 24 [current_design]
