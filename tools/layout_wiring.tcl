# opens, dead ends, rings and joints of the loaded layout, by metal alone; read by syn/layout_drc.tcl
set wiring [check_wiring]
