# router, equivalence checker and the netlist simulation; every other file speaks of them by these names

ROUTER     := laypnr
CHECKER    := eqcheck
ROUTER_EXE  = $(shell command -v $(ROUTER))

# the stock flow with the router in place of openroad: (folder, top, netlist, ports of the MAC domain);
# the wiring check of the final layout uses a command of the router's own
PNR_FLOW = SYN_MAC_PORTS="$(4)" PNR_WIRING_TCL=$(CURDIR)/tools/layout_wiring.tcl \
           $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) PNR_ROOT=$(CURDIR) PNR_TOP=$(2) \
           PNR_NETLIST=$(abspath $(3)) WORK_HOME=$(abspath $(1)) \
           OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) finish

# reference of the RTL for the equivalence check: (output, top, parameters, file lists)
EQ_REF = $(SYNTH) ref --top $(2) $(foreach p,$(3),-G $(p)) -I rtl/include -D ALK_ASAP7 --empty-blackboxes \
         $(foreach f,$(4),-f $(f)) -o $(1)

# job of the equivalence check, run in the job's folder with its inputs one folder below:
# (folder, top, clocks); every clock is listed, so crossings between them go unchecked (control_rule off)
define EQ_JOB
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/routed.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(2)'" \
	  "verilog_design2_top: '$(2)'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach l,$(SYN_CELL_LIBS),'$(l)'))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "control_rule: off" \
	  "clock: [$(subst $(eval) ,$(comma) ,$(foreach c,$(3),'$(c)'))]" \
	  "hints: ['in/stages']" \
	  "report_json: 'report.json'" \
	  "log_file: 'check.log'" \
	  "budget_wall_s: $(EQ_WALL)" \
	  > $(1)/job.yaml
endef
comma := ,

# the stages instantiate the macros, and the checker leaves them out as hints unless each netlist also
# declares the black boxes, so the boxes of the reference are appended to every stage: (folder)
define EQ_HINTS
	@if [ -f $(1)/in/ref.v.boxes ]; then \
	  for stage in $(1)/in/stages/*.v; do \
	    [ -f $$stage ] && cat $(1)/in/ref.v.boxes >> $$stage || exit 1; \
	  done; \
	fi
endef

EQ_WALL ?= 3600
EQ_RUN   = (cd $(1) && $(CHECKER) --config job.yaml)

# netlist simulation with the kit's cell models, timing checks off
GATE_SIM = $(SIM) sim -f $(1) --top $(2) --seed $(3) -nospecify --build-threads 2 --threads 1 $(4)
