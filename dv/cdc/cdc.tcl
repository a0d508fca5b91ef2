# yosys -c dv/cdc/cdc.tcl, with CDC_PORTS and CDC_FILES set

set ports $::env(CDC_PORTS)
set files $::env(CDC_FILES)
set top alk_switch

# The crossing wrappers, and the units of one clock with no synchronizer inside, are black boxes.
# Each input of a box belongs to the domain of its clock port, and each output starts a path in
# that domain, where * stands for every port. The inputs left out (d, rst_in, mac_rst) are the
# synchronizers' own asynchronous inputs.
# types, clock port, inputs of that clock, outputs of that clock
set units {
  alk_fdb alk_psfp alk_sched alk_xbar alk_obuf
  alk_ibuf_admit alk_ibuf_free alk_ibuf_rx alk_ibuf_tx alk_ibuf_voq
  alk_tsel_walker alk_tsel_gate alk_tsel_launch alk_port_tx_parse
  alk_time_calc alk_time_scale alk_time_step
  alk_csr_axil alk_csr_counters alk_csr_regs alk_csr_sched alk_csr_tbl alk_csr_time
  alk_fifo alk_ram_sp alk_ram_1r1w
}
set boxes [list \
  {alk_sync_bit clk {} {q}} \
  {alk_sync_reset clk {} {rst_out}} \
  {alk_cdc_pulse src_clk {src_pulse src_rst} {}} \
  {alk_cdc_pulse dst_clk {dst_rst} {dst_pulse}} \
  {alk_cdc_bundle src_clk {src_valid src_data src_rst} {src_ready}} \
  {alk_cdc_bundle dst_clk {dst_rst} {dst_valid dst_data}} \
  {alk_async_fifo wr_clk {wr_valid wr_data wr_rst} {wr_ready}} \
  {alk_async_fifo rd_clk {rd_ready rd_rst} {rd_valid rd_data}} \
  {alk_port_reset clk_core {rst_core} {port_rst_core}} \
  {alk_port_reset mac_clk {} {port_rst_mac}} \
  [list $units clk * *]]

proc types {names} {
  set selection {}
  foreach name $names {
    lappend selection t:$name
    if {[llength $selection] > 1} {
      lappend selection %u
    }
  }
  return $selection
}

proc ports {names} {
  return "\[[join $names ,]\]"
}

# elaborate and flatten with the boxes left as instances
set box_options {}
foreach entry $boxes {
  foreach type [lindex $entry 0] {
    if {[lsearch $box_options $type] < 0} {
      lappend box_options --blackboxed-module $type
    }
  }
}
yosys read_slang -f $files --top $top -G NUM_PORTS=$ports {*}$box_options
yosys hierarchy -top $top

# single-bit wires and bitwise cells cut into bits, so that a path follows the bits of the per-port
# vectors and not the whole vectors
yosys memory_collect
yosys opt_clean
yosys splitcells
yosys splitnets -ports -format __
yosys cd $top

set domains [list clk_core]
for {set p 0} {$p < $ports} {incr p} {
  lappend domains "mac_clk_${p}_"
}

# Flops and register arrays of each domain, and the boxes of each domain with the outputs that start
# its paths. A read of an array counts as its clock's flop.
set sequential "t:\$*dff* t:\$dlatch* %u t:\$mem* %u"
set index 0
foreach domain $domains {
  yosys select -set ff$index w:$domain %co1:+\[CLK,EN,WR_CLK,RD_CLK\] {*}$sequential %i
  yosys select -set src$index @ff$index %co1 @ff$index %d
  set k 0
  foreach entry $boxes {
    lassign $entry names clock ins outs
    yosys select -set box${index}_$k w:$domain %co1:+[ports $clock] {*}[types $names] %i
    if {$outs eq "*"} {
      yosys select -set src$index @src$index @box${index}_$k %co1 @box${index}_$k %d %u
    } elseif {[llength $outs] > 0} {
      yosys select -set src$index @src$index @box${index}_$k %co1:+[ports $outs] @box${index}_$k %d %u
    }
    incr k
  }
  yosys log "CDC DOMAIN $domain flops"
  yosys select -count @ff$index
  incr index
}

# a flop or box on no domain clock
proc every {prefix count} {
  set selection {}
  for {set i 0} {$i < $count} {incr i} {
    lappend selection @$prefix$i
    if {$i > 0} {
      lappend selection %u
    }
  }
  return $selection
}

yosys log "CDC UNCLOCKED"
yosys select -list {*}$sequential {*}[every ff $index] %d
set k 0
foreach entry $boxes {
  set clocked {}
  for {set i 0} {$i < $index} {incr i} {
    lappend clocked @box${i}_$k
    if {$i > 0} {
      lappend clocked %u
    }
  }
  yosys select -list {*}[types [lindex $entry 0]] {*}$clocked %d
  incr k
}

# a domain clock on any port of a box but its clock ports
set clock_ports {}
foreach entry $boxes {
  foreach type [lindex $entry 0] {
    dict lappend clock_ports $type [lindex $entry 1]
  }
}
set clocks {}
foreach domain $domains {
  lappend clocks w:$domain
}
yosys select -set clocks {*}$clocks
yosys log "CDC CLOCKDATA"
dict for {type names} $clock_ports {
  yosys select -list @clocks %co1:-[ports $names] t:$type %i
}

# everything that a domain's flops and box outputs reach through logic alone, then the flops and
# box inputs of another domain in that cone
set index 0
foreach domain $domains {
  yosys select -set cone @src$index %coe*
  yosys log "CDC CROSSING $domain flop"
  yosys select -set bad @cone %co1 {*}$sequential %i @ff$index %d
  yosys select -list @bad %co1 @bad %d
  set k 0
  foreach entry $boxes {
    lassign $entry names clock ins outs
    if {$ins eq "*"} {
      yosys log "CDC CROSSING $domain box.$clock"
      yosys select -list @cone %co1 {*}[types $names] %i @box${index}_$k %d
    } elseif {[llength $ins] > 0} {
      yosys log "CDC CROSSING $domain $names.$clock"
      yosys select -list @cone %co1:+[ports $ins] {*}[types $names] %i @box${index}_$k %d
    }
    incr k
  }
  incr index
}

# a multi-bit value in bit synchronizers
yosys log "CDC MULTIBIT"
yosys select -list t:alk_sync_bit r:WIDTH>1 %i
yosys log "CDC END"
