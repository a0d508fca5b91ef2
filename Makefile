include tools/tools.mk
include syn/config.mk
include tools/synth.mk
include syn/units.mk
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

# a check prints one PASS or FAIL line and leaves its log in build/checks
define run_check
	@mkdir -p $(dir $(BUILD)/checks/$(1))
	@if $(2) > $(BUILD)/checks/$(1).log 2>&1; then \
	  echo "PASS $(1)"; \
	else \
	  echo "FAIL $(1) ($(BUILD)/checks/$(1).log)"; tail -n 30 $(BUILD)/checks/$(1).log; \
	  echo $(1) >> $(BUILD)/checks/failed; \
	fi
endef

define end_checks
	@if [ -s $(BUILD)/checks/failed ]; then echo "failed: $$(cat $(BUILD)/checks/failed | tr '\n' ' ')"; rm -f $(BUILD)/checks/failed; exit 1; fi
endef

.PHONY: all lint test test-long test-simulator elab ci clean manifest versions synth

all: lint test elab

LINT_CHECKS := $(foreach n,$(LINT_PORTS),lint/verilator-$(n) lint/slang-$(n))
ELAB_CHECKS := $(foreach n,$(LINT_PORTS),elab/structure-$(n))

lint/verilator-%:
	$(call run_check,$@,$(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint/waivers.vlt -f $(DESIGN_F) --top-module $(TOP) -GNUM_PORTS=$*)

lint/slang-%:
	$(call run_check,$@,$(SLANG) -q -Irtl/include -f $(DESIGN_F) --top $(TOP) -G NUM_PORTS=$* -Werror)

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


manifest:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/tests.txt
	@$(foreach t,$(if $(LONG),$(TESTS_LONG),$(TESTS)),echo "$(t)|$($(t)_FILES)|$($(t)_TOP)|$($(t)_SEED)|$($(t)_ARGS)|$($(t)_RANDOM_INIT)|$($(t)_TIMEOUT)|$($(t)_BUILD)" >> $(BUILD)/tests.txt;)
	@touch $(BUILD)/tests.txt

test: manifest
	@mkdir -p $(BUILD)/checks
	@rm -f $(BUILD)/checks/failed
	@$(MAKE) --no-print-directory -k test-simulator $(if $(ONLY)$(LONG),,test/verilator-top_unicast)
	$(end_checks)

test-simulator:
	@$(SIM_RUNNER) $(BUILD)/tests.txt --out $(BUILD)/test $(if $(ONLY),--only $(ONLY)) || echo test/simulator >> $(BUILD)/checks/failed

test/verilator-top_unicast:
	$(call run_check,$@,bash dv/top/verilator_run.sh unicast 11)

# the acceptance runs that take over an hour each, kept out of make test
test-long:
	@$(MAKE) --no-print-directory test LONG=1

CI_TARGETS := formal test mutants lint elab

ci:
	@bash dv/ci_checks.sh $(CI_TARGETS)

# one target of make ci, under the job budget of the make that runs them all
ci-target/%:
	@bash dv/ci_checks.sh --one $*

versions:
	@$(SIM_VERSION); $(SYNTH_VERSION); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(BUILD)

.PHONY: mutants
mutants:
	@$(MUTANT_RUNNER) --table dv/mutants/table.csv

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
