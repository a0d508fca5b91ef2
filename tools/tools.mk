# simulator, synthesis lint and their options; every other file speaks of them by these names

SIM          := poppy
SIM_VERSION   = $(SIM) --version
SIM_RUNNER   := python3 tools/run_sim_tests.py

SYNTH        := gatesyn
SYNTH_VERSION = $(SYNTH) --version

# structural check: latches, loops, undriven and multiply driven nets are refused
ELAB_CMD      = $(SYNTH) lint --rules chip --no-latches --empty-blackboxes --top $(1) -G NUM_PORTS=$(2) -I rtl/include $(3) -f $(4)

.PHONY: tools-check
tools-check:
	@for tool in $(SIM) $(SYNTH); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "FAIL setup: $$tool not found"; exit 1; }; \
	done

MUTANT_RUNNER := python3 tools/run_mutants.py
