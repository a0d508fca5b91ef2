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

# every MAC clock is asynchronous to the core and to every other MAC clock
set mac_groups {}
set mac_ports [get_ports -quiet {mac_clk[*]}]
for {set p 0} {$p < [llength $mac_ports]} {incr p} {
  create_clock -name mac_clk_$p -period $mac_period [get_ports "mac_clk\[$p\]"]
  lappend mac_groups -group mac_clk_$p
}

# a unit of one port has a single MAC clock, and the build names the ports of its domain
set domain_names {}
if {[llength $mac_ports] == 0 && [llength [get_ports -quiet mac_clk]] == 1} {
  set mac_ports [get_ports mac_clk]
  create_clock -name mac_clk -period $mac_period $mac_ports
  lappend mac_groups -group mac_clk
  if {[info exists ::env(SYN_MAC_PORTS)]} {
    foreach name [split [string trim $::env(SYN_MAC_PORTS)]] {
      foreach port [get_ports -quiet $name] {
        lappend domain_names [get_full_name $port]
      }
    }
  }
}
if {[llength $mac_groups] > 0} {
  set_clock_groups -asynchronous -group clk_core {*}$mac_groups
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

set_max_fanout 24 [current_design]
