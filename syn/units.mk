# synthesis of single units as their own top, 16 ports and macro RAMs as in make synth

SYN_UNITS      := alk_sched alk_csr alk_time
SYN_UNIT_PORTS := 16
SYN_UNIT_SDC   := syn/alk_unit.sdc

SYN_UNIT_LIST_alk_sched := rtl/sched/sched.f
SYN_UNIT_LIST_alk_csr   := rtl/csr/csr.f
SYN_UNIT_LIST_alk_time  := rtl/time/time.f

SYN_UNIT_CHECKS := $(foreach u,$(SYN_UNITS),synth-unit/$(u))

.PHONY: synth-units

synth-unit/%: SYN_TOP = $*
synth-unit/%: SYN_SDC = $(SYN_UNIT_SDC)
synth-unit/%: SYN_FILELISTS = rtl/lib/asap7_boxes.f rtl/lib/lib.f $(SYN_UNIT_LIST_$*)

# the run keeps its own report files, so it runs in a subshell of its own inside the check
synth-unit/%:
	@mkdir -p $(BUILD)/synth/$*
	@rm -f $(BUILD)/synth/$*/summary.txt $(BUILD)/synth/$*/paths.txt $(BUILD)/synth/$*/netlist.v
	$(call run_check,$@,($(call SYN_RUN,$(BUILD)/synth/$*,$(SYN_UNIT_PORTS))))

# the unit checks only record a failure, so every unit runs before the summary
synth-units: $(SYN_UNIT_CHECKS)
	@python3 syn/report.py $(foreach u,$(SYN_UNITS),$(BUILD)/synth/$(u)) || echo synth/report >> $(BUILD)/checks/failed
	$(end_checks)
