# run by syn/layout_signoff.tcl in a process of its own; the database is never written back
read_db $::env(RESULTS_DIR)/6_final.odb
set block [ord::get_db_block]

# pin edge blockages, as marked and counted when they were made
set record [odb::dbIntProperty_find $block pin_edges]
if {$record eq "NULL"} {
  error "6_final.odb holds no record of the pin edge blockages"
}
set removed 0
foreach obstruction [$block getObstructions] {
  if {[odb::dbBoolProperty_find $obstruction pin_edge] ne "NULL"} {
    odb::dbObstruction_destroy $obstruction
    incr removed
  }
}

set report $::env(REPORTS_DIR)/6_final_drc.rpt
drt::check_drc -output_file $report
set violations 0
set file [open $report]
foreach line [split [read $file] "\n"] {
  if {[regexp {^\s*violation type:} $line]} {
    incr violations
  }
}
close $file

# opens and dead ends, which the DRC check leaves out; the router's command for them sits with the tools
source $::env(PNR_WIRING_TCL)

puts "drc $violations blockages [$record getValue] removed $removed wiring $wiring"
