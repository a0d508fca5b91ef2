# run after the final report on the extracted layout; one fact per line, read by syn/layout_report.py

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/signoff.txt w]
puts $out "design $::env(DESIGN_NAME)"

# cells without fill, taps and end caps
set cells 0
set area 0.0
array set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    set name [$master getName]
    if {![info exists macros($name)]} { set macros($name) 0 }
    incr macros($name)
  }
}
puts $out "cells $cells"
puts $out [format "area %.1f" $area]
foreach name [lsort [array names macros]] {
  puts $out "macro $name $macros($name)"
}

# nets other than supplies, clock nets among them, with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# period and source ports of every clock
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  if {[llength $sources] == 0} {
    set sources none
  }
  puts $out [format "clock %s period %.1f source %s" [get_name $clock] [get_property $clock period] \
               [join [lsort $sources] ,]]
}

# worst slack of a path group at a corner, or none where the group has no path
proc worst_slack {group delay corner_name} {
  set paths [find_timing_paths -path_group $group -path_delay $delay -corner $corner_name \
               -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# setup and hold per corner and clock
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    set line "timing $corner_name $clock_name"
    foreach {check delay} {setup max hold min} {
      append line " $check [worst_slack $clock_name $delay $corner_name]"
    }
    puts $out $line
  }
}

# recovery and removal; none is right only where no set or clear pin can change
set async_pins 0
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] eq "X"} {
    incr async_pins
  }
}
puts $out "async_pins $async_pins"
foreach corner [sta::corners] {
  set corner_name [$corner name]
  set line "async $corner_name"
  foreach {check delay} {recovery max removal min} {
    append line " $check [worst_slack asynchronous $delay $corner_name]"
  }
  puts $out $line
}

# crossings by kind: every path between two clocks, which must lie under one of the maximum delays of
# the constraints, since a path timed against the edges of two unrelated clocks is no check at all
proc crossing_kind {start end} {
  if {[string match *.u_sync_mark.meta_reg* $end]} {
    return mark
  } elseif {[string match *.meta_reg* $end]} {
    return synchronizer
  } elseif {[string match *.hold_reg* $start] && [string match *.dst_data_reg* $end]} {
    return bundle
  } elseif {[string match *.mem* $start]} {
    return fifo
  }
  return other
}

foreach corner [sta::corners] {
  set corner_name [$corner name]
  set found {}
  foreach kind {synchronizer bundle fifo mark other unbounded} {
    dict set found $kind [list 0 none none]
  }
  foreach source [all_clocks] {
    foreach target [all_clocks] {
      if {$source eq $target} {
        continue
      }
      foreach {check delay} {setup max hold min} {
        set paths [find_timing_paths -from $source -to $target -path_delay $delay -corner $corner_name \
                     -group_path_count 10000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
        foreach path $paths {
          if {[$path is_path_delay]} {
            set kind [crossing_kind [get_full_name [get_property $path startpoint]] \
                        [get_full_name [get_property $path endpoint]]]
          } else {
            set kind unbounded
          }
          lassign [dict get $found $kind] count setup hold
          set slack [get_property $path slack]
          if {$check eq "setup"} {
            incr count
            if {$setup eq "none" || $slack < $setup} {
              set setup $slack
            }
          } elseif {$hold eq "none" || $slack < $hold} {
            set hold $slack
          }
          dict set found $kind [list $count $setup $hold]
        }
      }
    }
  }
  dict for {kind result} $found {
    lassign $result count setup hold
    set line "crossing $corner_name $kind paths $count"
    foreach {check value} [list setup $setup hold $hold] {
      if {$value eq "none"} {
        append line " $check none"
      } else {
        append line [format " %s %.1f" $check $value]
      }
    }
    puts $out $line
  }
}

# DRC and wiring of the final layout, read again in a process of its own because the flow has removed
# every blockage from the design held here
set start [clock milliseconds]
set failed [catch {exec {*}$::env(OPENROAD_CMD) [file join [file dirname $::env(POST_FINAL_REPORT_TCL)] \
                     layout_drc.tcl] 2>@1} output]
set log [open $::env(LOG_DIR)/6_final_drc.log w]
puts $log $output
close $log
if {$failed || ![regexp -line {^drc \d+ blockages \d+ removed \d+ wiring \d+$} $output line]} {
  error "the DRC check of the final layout failed, see 6_final_drc.log"
}
puts $out [format "%s seconds %.1f" $line [expr {([clock milliseconds] - $start) / 1000.0}]]
close $out
