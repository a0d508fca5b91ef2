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
for {set p 0} {$p < [llength $mac_ports]} {incr p} {
  create_clock -name mac_clk_$p -period $mac_period [get_ports "mac_clk\[$p\]"]
  lappend mac_names mac_clk_$p
}
set mac_bus [expr {[llength $mac_names] > 0}]

# a unit of one port has a single MAC clock, and the build names the ports of its domain
set domain_names {}
if {[llength $mac_ports] == 0 && [llength [get_ports -quiet mac_clk]] == 1} {
  set mac_ports [get_ports mac_clk]
  create_clock -name mac_clk -period $mac_period $mac_ports
  lappend mac_names mac_clk
  if {[info exists ::env(SYN_MAC_PORTS)]} {
    foreach name [split [string trim $::env(SYN_MAC_PORTS)]] {
      foreach port [get_ports -quiet $name] {
        lappend domain_names [get_full_name $port]
      }
    }
  }
}
# a unit's inputs and outputs meet registers of its neighbours in the core domain
set clock_names [list [get_full_name $core_port]]
foreach port $mac_ports {
  lappend clock_names [get_full_name $port]
}
set inputs {}
set mac_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $domain_names $name] >= 0} {
    lappend mac_inputs $port
  } elseif {[lsearch -exact $clock_names $name] < 0} {
    lappend inputs $port
  }
}
set outputs {}
set mac_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $domain_names [get_full_name $port]] >= 0} {
    lappend mac_outputs $port
  } else {
    lappend outputs $port
  }
}
set core_delay [expr {$io_share * $core_period}]
set_input_delay -max $core_delay -clock clk_core $inputs
set_input_delay -min 0 -clock clk_core $inputs
set_output_delay -max $core_delay -clock clk_core $outputs
set_output_delay -min 0 -clock clk_core $outputs
if {[llength $domain_names] > 0} {
  set mac_delay [expr {$io_share * $mac_period}]
  set_input_delay -max $mac_delay -clock mac_clk $mac_inputs
  set_input_delay -min 0 -clock mac_clk $mac_inputs
  set_output_delay -max $mac_delay -clock mac_clk $mac_outputs
  set_output_delay -min 0 -clock mac_clk $mac_outputs
}

# A unit with a MAC clock bus times every port against the core clock. Its MAC domain ports are timed
# in the whole build, where they join registers of their own MAC clock, and not here.
if {$mac_bus} {
  foreach mac_name $mac_names {
    set_false_path -from $inputs -to [get_clocks $mac_name]
    set_false_path -from [get_clocks $mac_name] -to $outputs
  }
}

# crossings, shared with the other constraint file; the layout flow reads a copy of this file, so the
# shared part is found beside the file that the flow was given
set constraint_file [expr {[info exists ::env(SDC_FILE)] ? $::env(SDC_FILE) : [info script]}]
source [file join [file dirname $constraint_file] alk_crossings.tcl]

set_max_fanout 24 [current_design]
