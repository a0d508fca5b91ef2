# times in ps, the unit of the ASAP7 cell libraries
set core_period 1875
set mac_period 6400
set io_share 0.2

# the core clock input is clk_core on alk_time and alk_csr, clk on alk_sched
set core_port [get_ports -quiet clk_core]
if {[llength $core_port] == 0} {
  set core_port [get_ports clk]
}
create_clock -name clk_core -period $core_period $core_port

set mac_names {}
set mac_ports [get_ports -quiet {mac_clk[*]}]
set num_ports [llength $mac_ports]
for {set p 0} {$p < $num_ports} {incr p} {
  create_clock -name mac_clk_$p -period $mac_period [get_ports "mac_clk\[$p\]"]
  lappend mac_names mac_clk_$p
}
if {$num_ports == 0 && [llength [get_ports -quiet mac_clk]] == 1} {
  set mac_ports [get_ports mac_clk]
  create_clock -name mac_clk -period $mac_period $mac_ports
  lappend mac_names mac_clk
}

# The build names the ports of the MAC domains. A unit of one port has one MAC clock for all of them. On
# a unit with a mac_clk bus each named bus is packed port-major, so MAC domain p owns its p-th slice.
set domain_names {}
if {[info exists ::env(SYN_MAC_PORTS)]} {
  set domain_names [regexp -all -inline {\S+} $::env(SYN_MAC_PORTS)]
}
set clock_names [list [get_full_name $core_port]]
foreach port $mac_ports {
  lappend clock_names [get_full_name $port]
}
set port_clock [dict create]
set bus_bits [dict create]
foreach pattern $domain_names {
  foreach port [get_ports -quiet $pattern] {
    set name [get_full_name $port]
    if {[lsearch -exact $clock_names $name] >= 0} {
      continue
    } elseif {[llength $mac_names] == 0} {
      error "$name is named as a MAC domain port of a unit without a MAC clock"
    } elseif {$num_ports == 0} {
      dict set port_clock $name mac_clk
    } elseif {[regexp {^(.+)\[([0-9]+)\]$} $name -> bus bit]} {
      dict set bus_bits $bus $bit $name
    } else {
      error "$name is not a bit of a bus and belongs to no single MAC clock"
    }
  }
}
dict for {bus bits} $bus_bits {
  set width [llength [get_ports "$bus\[*\]"]]
  if {$width % $num_ports != 0} {
    error "$bus has $width bits, which do not split evenly among $num_ports MAC clocks"
  }
  set slice [expr {$width / $num_ports}]
  dict for {bit name} $bits {
    if {$bit >= $width} {
      error "bit $bit of $bus lies outside its $width bits"
    }
    dict set port_clock $name mac_clk_[expr {$bit / $slice}]
  }
}

# every other port meets registers of its neighbours in the core domain
foreach clock_name [linsert $mac_names 0 clk_core] {
  set inputs($clock_name) {}
  set outputs($clock_name) {}
}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[dict exists $port_clock $name]} {
    lappend inputs([dict get $port_clock $name]) $port
  } elseif {[lsearch -exact $clock_names $name] < 0} {
    lappend inputs(clk_core) $port
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[dict exists $port_clock $name]} {
    lappend outputs([dict get $port_clock $name]) $port
  } else {
    lappend outputs(clk_core) $port
  }
}

set periods [list clk_core $core_period]
foreach mac_name $mac_names {
  lappend periods $mac_name $mac_period
}
foreach {clock_name period} $periods {
  set delay [expr {$io_share * $period}]
  if {[llength $inputs($clock_name)] > 0} {
    set_input_delay -max $delay -clock $clock_name $inputs($clock_name)
    set_input_delay -min 0 -clock $clock_name $inputs($clock_name)
  }
  if {[llength $outputs($clock_name)] > 0} {
    set_output_delay -max $delay -clock $clock_name $outputs($clock_name)
    set_output_delay -min 0 -clock $clock_name $outputs($clock_name)
  }
}

# crossings, shared with the other constraint file; the layout flow reads a copy of this file, so the
# shared part is found beside the file that the flow was given
set constraint_file [expr {[info exists ::env(SDC_FILE)] ? $::env(SDC_FILE) : [info script]}]
source [file join [file dirname $constraint_file] alk_crossings.tcl]

set_max_fanout 24 [current_design]
