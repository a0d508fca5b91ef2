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

# crossings, shared with the other constraint file; the layout flow reads a copy of this file, so the
# shared part is found beside the file that the flow was given
set constraint_file [expr {[info exists ::env(SDC_FILE)] ? $::env(SDC_FILE) : [info script]}]
source [file join [file dirname $constraint_file] alk_crossings.tcl]

# wide nets are buffered in synthesis already, so its timing is close to the layout's
set_max_fanout 24 [current_design]
