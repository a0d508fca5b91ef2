# DRC check of the final layout by the router's own rules, run by syn/layout_signoff.tcl in a process of
# its own that prints the counts for signoff.txt. The M5 blockages over the macro pin edges are removed
# first. The supply straps cross them, and the check counts every such crossing as a short, although a
# blockage is no shape of the layout. The database is read and never written back.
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

puts "drc $violations blockages [$record getValue] removed $removed"
