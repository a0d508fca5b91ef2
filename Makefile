include tools/tools.mk

BUILD      := build
TOP        := alk_switch
DESIGN_F   := rtl/alk_switch.f
CHECKERS_F := dv/checkers.f
LINT_PORTS := 16 4
VERILATOR  := verilator
SLANG      := slang

TESTS :=
-include $(sort $(wildcard dv/*/tests.mk))

# a check prints one PASS or FAIL line and leaves its log in build/checks
define run_check
	@mkdir -p $(BUILD)/checks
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

.PHONY: all lint test elab ci clean manifest versions

all: lint test elab

lint:
	@rm -f $(BUILD)/checks/failed
	$(foreach n,$(LINT_PORTS),$(call run_check,lint/verilator-$(n),$(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint/waivers.vlt -f $(DESIGN_F) --top-module $(TOP) -GNUM_PORTS=$(n))
	)
	$(foreach n,$(LINT_PORTS),$(call run_check,lint/slang-$(n),$(SLANG) -q -Irtl/include -f $(DESIGN_F) --top $(TOP) -G NUM_PORTS=$(n) -Werror)
	)
	$(end_checks)

elab:
	@rm -f $(BUILD)/checks/failed
	$(foreach n,$(LINT_PORTS),$(call run_check,elab/structure-$(n),$(call ELAB_CMD,$(TOP),$(n),-D ALK_ASAP7 -f rtl/lib/asap7_boxes.f,$(DESIGN_F)))
	)
	$(end_checks)

manifest:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/tests.txt
	@$(foreach t,$(TESTS),echo "$(t)|$($(t)_FILES)|$($(t)_TOP)|$($(t)_SEED)|$($(t)_ARGS)" >> $(BUILD)/tests.txt;)
	@touch $(BUILD)/tests.txt

test: manifest
	@$(SIM_RUNNER) $(BUILD)/tests.txt --out $(BUILD)/test $(if $(ONLY),--only $(ONLY))

ci:
	@bash dv/ci_checks.sh

versions:
	@$(SIM_VERSION); $(SYNTH_VERSION); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(BUILD)

.PHONY: mutants
mutants:
	@$(MUTANT_RUNNER) --table dv/mutants/table.csv
