include tools/tools.mk
include syn/config.mk
include tools/synth.mk
include syn/units.mk
include tools/pnr.mk
include syn/pnr.mk
.DEFAULT_GOAL := all

BUILD      := build
TOP        := alk_switch
DESIGN_F   := rtl/alk_switch.f
LINT_PORTS := 16 4
VERILATOR  := verilator
SLANG      := slang

TESTS :=
-include $(sort $(wildcard dv/*/tests.mk))
include dv/formal/formal.mk

# a check prints one PASS or FAIL line and leaves its log in build/checks; a third argument runs after a
# failure is recorded
define run_check
	@mkdir -p $(dir $(BUILD)/checks/$(1))
	@if $(2) > $(BUILD)/checks/$(1).log 2>&1; then \
	  echo "PASS $(1)"; \
	else \
	  echo "FAIL $(1) ($(BUILD)/checks/$(1).log)"; tail -n 30 $(BUILD)/checks/$(1).log; \
	  echo $(1) >> $(BUILD)/checks/failed; $(3) \
	fi
endef

define end_checks
	@if [ -s $(BUILD)/checks/failed ]; then echo "failed: $$(cat $(BUILD)/checks/failed | tr '\n' ' ')"; rm -f $(BUILD)/checks/failed; exit 1; fi
endef

.PHONY: all lint test test-long test-times elab ci clean manifest versions synth coverage

all: lint test elab

LINT_CHECKS := $(foreach n,$(LINT_PORTS),lint/verilator-$(n) lint/slang-$(n)) lint/cdc-4
ELAB_CHECKS := $(foreach n,$(LINT_PORTS),elab/structure-$(n))

lint/verilator-%:
	$(call run_check,$@,$(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint/waivers.vlt -f $(DESIGN_F) --top-module $(TOP) -GNUM_PORTS=$*)

lint/slang-%:
	$(call run_check,$@,$(SLANG) -q -Irtl/include -f $(DESIGN_F) --top $(TOP) -G NUM_PORTS=$* -Werror)

# every crossing between clk_core and the MAC clocks goes through a synchronizer wrapper; make lint
# checks the 4-port build, and lint/cdc-16 the 16-port one, which takes several minutes
lint/cdc-%:
	$(call run_check,$@,python3 dv/cdc/cdc_check.py --ports $* --files $(DESIGN_F) --log $(BUILD)/checks/lint/cdc-$*.netlist.log)

elab/structure-%:
	$(call run_check,$@,$(call ELAB_CMD,$(TOP),$*,-D ALK_ASAP7 -f rtl/lib/asap7_boxes.f,$(DESIGN_F)))

lint:
	@rm -f $(BUILD)/checks/failed
	@$(MAKE) --no-print-directory -k $(LINT_CHECKS)
	$(end_checks)

elab:
	@rm -f $(BUILD)/checks/failed
	@$(MAKE) --no-print-directory -k $(ELAB_CHECKS)
	$(end_checks)


# Where each test runs under make test: the 4-port top-level testbench in the 4-port Verilator build, a
# unit testbench in a Verilator build of its own, and the 16-port testbench, the random start states, the
# tests that set elaboration options (-G) and the testbenches of VLT_REFUSED in the simulator. NAME_BUILD
# set to sim keeps one test in the simulator.
VLT_REFUSED :=

ci_build = $(strip \
  $(if $($(1)_BUILD),$(filter-out sim,$($(1)_BUILD)), \
  $(if $($(1)_RANDOM_INIT)$(filter -%,$($(1)_ARGS)),, \
  $(if $(filter $(TOP_TB_FILES_16),$($(1)_FILES)),, \
  $(if $(filter $(TOP_TB_FILES),$($(1)_FILES)),vlt4, \
  $(if $(filter $($(1)_FILES)@$($(1)_TOP),$(VLT_REFUSED)),,vlt))))))

# make test-long runs every test of make test in the other simulator where it can, and the tests of
# TESTS_LONG in both, the Verilator run named NAME_vlt
long_build = $(if $(call ci_build,$(1)),,$(if $(filter $(TOP_TB_FILES_16),$($(1)_FILES)),vlt16))
long_tests = $(foreach t,$(TESTS),$(if $(call ci_build,$(t)),$(t),$(if $(call long_build,$(t)),$(t))))

manifest_row = echo "$(1)|$($(2)_FILES)|$($(2)_TOP)|$($(2)_SEED)|$($(2)_ARGS)|$($(2)_RANDOM_INIT)|$($(2)_TIMEOUT)|$(3)" >> $(4);

manifest:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/tests.txt $(BUILD)/tests-long.txt
	@$(foreach t,$(TESTS),$(call manifest_row,$(t),$(t),$(call ci_build,$(t)),$(BUILD)/tests.txt))
	@$(foreach t,$(call long_tests),$(call manifest_row,$(t),$(t),$(call long_build,$(t)),$(BUILD)/tests-long.txt))
	@$(foreach t,$(TESTS_LONG),$(call manifest_row,$(t),$(t),,$(BUILD)/tests-long.txt))
	@$(foreach t,$(TESTS_LONG),$(call manifest_row,$(t)_vlt,$(t),vlt16,$(BUILD)/tests-long.txt))
	@touch $(BUILD)/tests.txt $(BUILD)/tests-long.txt

test: manifest
	@mkdir -p $(BUILD)/checks
	@rm -f $(BUILD)/checks/failed
	@$(SIM_RUNNER) $(BUILD)/tests.txt --out $(BUILD)/test $(if $(ONLY),--only $(ONLY)) || echo test >> $(BUILD)/checks/failed
	$(end_checks)

test-long: manifest
	@mkdir -p $(BUILD)/checks
	@rm -f $(BUILD)/checks/failed
	@$(SIM_RUNNER) $(BUILD)/tests-long.txt --out $(BUILD)/test-long $(if $(ONLY),--only $(ONLY)) || echo test-long >> $(BUILD)/checks/failed
	$(end_checks)

# expected CPU seconds of each test, compile and build, updated from the last make test and make test-long
test-times:
	@awk '{ seconds[$$1] = $$2 } END { for (name in seconds) print name, seconds[name] }' dv/test_times.txt \
	  $(wildcard $(BUILD)/test/times.txt $(BUILD)/test-long/times.txt) | sort > $(BUILD)/test_times.txt
	@mv $(BUILD)/test_times.txt dv/test_times.txt

# Line and branch coverage of the Verilator runs of make test, with the cover points of the test plan.
# Under make ci it only merges the data that make test wrote. Run alone, it first runs the tests of the
# Verilator builds.
coverage: manifest
	@mkdir -p $(BUILD)/checks
	@rm -f $(BUILD)/checks/failed
	@$(if $(COVERAGE_MERGE),true,$(SIM_RUNNER) $(BUILD)/tests.txt --out $(BUILD)/test --verilator-only $(if $(ONLY),--only $(ONLY))) || true
	@python3 dv/coverage/coverage.py --manifest $(BUILD)/tests.txt --build $(BUILD) || echo coverage >> $(BUILD)/checks/failed
	$(end_checks)

CI_TARGETS := test coverage formal mutants lint elab

ci:
	@bash dv/ci_checks.sh $(CI_TARGETS)

# one target of make ci, under the job budget of the make that runs them all; coverage merges the data
# of make test, so it waits for it
ci-target/coverage: ci-target/test

ci-target/%:
	@bash dv/ci_checks.sh --one $*

versions:
	@$(SIM_VERSION); $(SYNTH_VERSION); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(BUILD)

.PHONY: mutants
mutants:
	@$(MUTANT_RUNNER) --table dv/mutants/table.csv --table dv/mutants/faults.csv

# synthesis of every build, then the summary of their reports
SYN_CHECKS := $(foreach n,$(SYN_BUILDS),synth/ports-$(n))

synth/ports-%:
	@mkdir -p $(BUILD)/synth/$*
	@rm -f $(BUILD)/synth/$*/summary.txt $(BUILD)/synth/$*/paths.txt $(BUILD)/synth/$*/netlist.v
	$(call run_check,$@,($(call SYN_RUN,$(BUILD)/synth/$*,$*)))

synth:
	@rm -f $(BUILD)/checks/failed
	@$(MAKE) --no-print-directory -k $(SYN_CHECKS)
	@python3 syn/report.py $(foreach n,$(SYN_BUILDS),$(BUILD)/synth/$(n)) || echo synth/report >> $(BUILD)/checks/failed
	$(end_checks)

# layout of the 4-port build unit by unit: synthesis, the flow to GDS, then the equivalence check of the
# routed netlist; every step is a check of its own, and the summary reads the reports of all units
PNR_CHECKS := $(foreach u,$(PNR_UNITS),pnr-unit/$(u))

# a failed layout step stops make, so the next step never reads old results
run_step = $(call run_check,$(1),$(2),exit 1;)

pnr-synth/%: SYN_TOP = $*
pnr-synth/%: SYN_SDC = $(PNR_SDC)
pnr-synth/%: SYN_FILELISTS = rtl/lib/asap7_boxes.f rtl/lib/lib.f $(SYN_UNIT_LIST_$*)
pnr-synth/%: SYN_NO_PORTS = $(filter $*,$(PNR_SINGLE))
pnr-synth/%: SYN_RESETS = $(PNR_RESETS_$*)
pnr-synth/%: SYN_MAC_PORTS = $(PNR_MAC_PORTS_$*)
pnr-synth/%: SYN_STAGES = $(BUILD)/pnr/$*/synth/stages
pnr-synth/%: SYN_THREADS = $(PNR_CORES)

pnr-synth/%:
	@rm -rf $(BUILD)/pnr/$*
	@mkdir -p $(BUILD)/pnr/$*/synth
	$(call run_step,$@,($(call SYN_RUN,$(BUILD)/pnr/$*/synth,$(PNR_PORTS))))

pnr-layout/%:
	@rm -rf $(BUILD)/pnr/$*/flow
	$(call run_step,$@,$(call PNR_FLOW,$(BUILD)/pnr/$*/flow,$*,$(BUILD)/pnr/$*/synth/netlist.v,$(PNR_MAC_PORTS_$*)))

PNR_RESULTS = $(BUILD)/pnr/$(1)/flow/results/asap7/$(1)/base

# the inputs are copied inside the first check, so that a missing layout fails it
pnr-eq/%:
	@rm -rf $(BUILD)/pnr/$*/eq
	@mkdir -p $(BUILD)/pnr/$*/eq/in
	$(call run_step,$@/ref,(cp -r $(BUILD)/pnr/$*/synth/stages $(BUILD)/pnr/$*/eq/in/stages && \
	  cp $(call PNR_RESULTS,$*)/6_final.v $(BUILD)/pnr/$*/eq/in/routed.v && \
	  $(call EQ_REF,$(BUILD)/pnr/$*/eq/in/ref.v,$*,$(if $(filter $*,$(PNR_SINGLE)),,NUM_PORTS=$(PNR_PORTS)),rtl/lib/asap7_boxes.f rtl/lib/lib.f $(SYN_UNIT_LIST_$*))))
	$(call EQ_HINTS,$(BUILD)/pnr/$*/eq)
	$(call EQ_JOB,$(BUILD)/pnr/$*/eq,$*,$(PNR_CLOCKS_$*))
	$(call run_step,$@,$(call EQ_RUN,$(BUILD)/pnr/$*/eq))

# the steps of one unit run in turn and stop at the first that fails; each can also be run alone on the
# results of the one before
pnr-unit/%:
	@$(MAKE) --no-print-directory pnr-synth/$*
	@$(MAKE) --no-print-directory pnr-layout/$*
	@$(MAKE) --no-print-directory pnr-eq/$*

# every unit runs and the summary always follows; it fails unless every unit of PNR_ALL_UNITS was laid out
PNR_REPORT_ARGS = --units "$(PNR_ALL_UNITS)" $(foreach u,$(PNR_ALL_UNITS),--clocks "$(u)=$(PNR_CLOCKS_$(u))") \
                  --core-period $(PNR_CORE_PERIOD) --mac-period $(PNR_MAC_PERIOD)

.PHONY: pnr gate-sim
pnr:
	@rm -f $(BUILD)/checks/failed
	@$(MAKE) --no-print-directory -k $(PNR_CHECKS) || [ -s $(BUILD)/checks/failed ] || echo pnr/units >> $(BUILD)/checks/failed
	@python3 syn/layout_report.py $(PNR_REPORT_ARGS) $(foreach u,$(PNR_UNITS),$(BUILD)/pnr/$(u)) || echo pnr/report >> $(BUILD)/checks/failed
	$(end_checks)

# the synthesized 4-port netlist under a top-level test, from unknown flops, with the kit's cell models
GATE_NETLIST ?= $(BUILD)/synth/$(PNR_PORTS)/netlist.v
GATE_CELLS   := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_TEST    := unicast
GATE_SEED    := 11

gate-sim:
	@rm -f $(BUILD)/checks/failed
	@$(if $(GATE_KEEP_NETLIST),true,$(MAKE) --no-print-directory synth/ports-$(PNR_PORTS))
	$(call run_check,gate-sim/top_$(GATE_TEST),$(call GATE_SIM,dv/gate/tb_gate.f,tb_gate,$(GATE_SEED),+test=$(GATE_TEST) $(GATE_NETLIST) $(GATE_CELLS)))
	$(call run_check,gate-sim/passed,grep -q "^TEST PASSED" $(BUILD)/checks/gate-sim/top_$(GATE_TEST).log)
	$(end_checks)
