# synthesis runs: the settings of syn/config.mk go to tools/synth.tcl through the environment

SYN_THREADS ?= 2
SYN_RESETS  ?= rst_core mac_rst
SYN_RUN      = SYN_OUT=$(1) SYN_PORTS=$(2) SYN_TOP="$(SYN_TOP)" SYN_SDC="$(SYN_SDC)" \
               SYN_LIBS="$(SYN_LIBS)" SYN_DONT_USE="$(SYN_DONT_USE)" SYN_DEFINES="$(SYN_DEFINES)" \
               SYN_INCLUDES="$(SYN_INCLUDES)" SYN_FILELISTS="$(SYN_FILELISTS)" SYN_PATHS="$(SYN_PATHS)" \
               SYN_THREADS="$(SYN_THREADS)" SYN_PARAMETERS="$(if $(SYN_NO_PORTS),,NUM_PORTS=$(2))" \
               SYN_RESETS="$(SYN_RESETS)" SYN_MAC_PORTS="$(SYN_MAC_PORTS)" SYN_STAGES="$(SYN_STAGES)" \
               $(SYNTH) --run-record $(1)/run.json tools/synth.tcl > $(1)/paths.txt 2> $(1)/log.txt
