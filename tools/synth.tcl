# run by tools/synth.mk; settings come from the environment, the reports go to SYN_OUT

proc env_list {name} {
  return [split [string trim $::env($name)]]
}

# read a simulator-style file list: +define+, +incdir+, -f and plain files
proc read_filelist {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [split [string trim $line]]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {$word eq ""} {
        continue
      } elseif {[string match "+define+*" $word]} {
        foreach name [lrange [split $word +] 2 end] {
          if {$name ne ""} { lappend ::defines $name }
        }
      } elseif {[string match "+incdir+*" $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} { lappend ::includes $dir }
        }
      } elseif {$word eq "-f"} {
        incr i
        read_filelist [lindex $words $i]
      } else {
        lappend ::sources $word
      }
    }
  }
}

set out $::env(SYN_OUT)
set top $::env(SYN_TOP)
set ports $::env(SYN_PORTS)
set path_count $::env(SYN_PATHS)
file mkdir $out

set_thread_count $::env(SYN_THREADS)
foreach lib [env_list SYN_LIBS] {
  read_liberty $lib
}
set_dont_use [env_list SYN_DONT_USE]

set ::defines [env_list SYN_DEFINES]
set ::includes [env_list SYN_INCLUDES]
set ::sources {}
foreach list [env_list SYN_FILELISTS] {
  read_filelist $list
}
set options [list -top $top -empty_blackboxes]
foreach parameter [env_list SYN_PARAMETERS] {
  lappend options -parameter $parameter
}
foreach name [lsort -unique $::defines] {
  lappend options -define $name
}
foreach dir [lsort -unique $::includes] {
  lappend options -include $dir
}
read_rtl {*}$options {*}[lsort -unique $::sources]
set_reset_inputs [env_list SYN_RESETS]
set_design_rules -same_polarity
read_sdc $::env(SYN_SDC)

# inner stages guide the equivalence check of the layout
set stage_options {}
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  lappend stage_options -stages $::env(SYN_STAGES)
}

set start [clock seconds]
synthesize {*}$stage_options
set elapsed [expr {[clock seconds] - $start}]
write_netlist $out/netlist.v

# summary: one fact per line, read by the report reader
set summary [open $out/summary.txt w]
puts $summary "build $top ports $ports"
puts $summary "seconds $elapsed"
set cells [get_cells *]
set area 0.0
set registers 0
array set macros {}
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    set name [get_property $cell ref_name]
    if {![info exists macros($name)]} { set macros($name) 0 }
    incr macros($name)
  }
}
puts $summary "cells [llength $cells]"
puts $summary "registers [llength [all_registers -cells]]"
puts $summary [format "area %.3f" $area]
foreach name [lsort [array names macros]] {
  puts $summary "macro $name $macros($name)"
}
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  set worst 1e30
  set failing 0
  foreach pin [all_registers -clock $clock -data_pins] {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} { set worst $slack }
    if {$slack < 0} { incr failing }
  }
  puts $summary [format "clock %s period %.1f worst %.1f failing %d" $name [get_property $clock period] $worst $failing]
}
close $summary

# worst endpoints of each clock, one line each, on standard output
foreach clock [all_clocks] {
  puts "clock [get_full_name $clock]"
  report_checks -to [get_clocks [get_full_name $clock]] -path_count $path_count -format end -digits 1
}

# paths between two clocks, one line per endpoint, for the crossing summary
foreach source [all_clocks] {
  foreach target [all_clocks] {
    if {$source eq $target} {
      continue
    }
    puts "crossing [get_full_name $source] [get_full_name $target]"
    report_checks -from $source -to $target -path_count 1000000 -format end -digits 1
  }
}

puts "estimate"
report_estimate -path_count 4
