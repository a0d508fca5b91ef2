FORMAL_DIR  = $(BUILD)/formal
SBY        := sby

# proofs and the tasks of their .sby files, every task must pass
FORMAL_PROOFS := sched xbar obuf_space fifo async_fifo port_reset tsel_gate resv_walk

sched_TASKS      := base step cover
xbar_TASKS       := prove cover
obuf_space_TASKS := base cover
fifo_TASKS       := prove cover
async_fifo_TASKS := rx_prove tx_prove rx_cover
port_reset_TASKS := prove cover
tsel_gate_TASKS  := base model cover tight
resv_walk_TASKS  := base cover

# proofs too long for CI, run by make formal-long
FORMAL_LONG := resv_fabric

resv_fabric_TASKS := base cover

# rows of the mutant table shown equivalent, each proved against the product
FORMAL_MUTANTS := M07 M12 M15 M32

FORMAL_CHECKS := $(addprefix formal/,$(FORMAL_PROOFS) $(FORMAL_LONG))
MUTANT_CHECKS := $(addprefix formal/mutant-,$(FORMAL_MUTANTS))

# Every task of every proof is a job of its own. The proofs with the longest tasks start first,
# so that they do not end the run alone.
FORMAL_JOBS  ?= $(shell nproc)
FORMAL_FIRST := tsel_gate resv_walk async_fifo
FORMAL_ORDER  = $(foreach proof,$(FORMAL_FIRST),$(filter $(proof),$(FORMAL_PROOFS))) $(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS))

.PHONY: formal formal-long $(FORMAL_CHECKS) $(MUTANT_CHECKS)

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/failed
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(if $(FORMAL_JOBS),-j$(FORMAL_JOBS)) $(addprefix formal/,$(FORMAL_ORDER)) $(MUTANT_CHECKS)
	@if [ -s $(FORMAL_DIR)/failed ]; then \
	  echo "failed: $$(tr '\n' ' ' < $(FORMAL_DIR)/failed)"; rm -f $(FORMAL_DIR)/failed; exit 1; \
	fi

formal-long:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/failed
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(if $(FORMAL_JOBS),-j$(FORMAL_JOBS)) $(addprefix formal/,$(FORMAL_LONG))
	@if [ -s $(FORMAL_DIR)/failed ]; then \
	  echo "failed: $$(tr '\n' ' ' < $(FORMAL_DIR)/failed)"; rm -f $(FORMAL_DIR)/failed; exit 1; \
	fi

# A task's wall time goes to its .time file and its processor time (user and system, with every
# solver it waited for) to its .cpu file. A task never stops make, even when it is killed, so that
# the proof's own rule reads every status and reports once.
define formal_task
.PHONY: formal-task/$(1)/$(2)
formal-task/$(1)/$(2):
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$(1)_$(2) $(FORMAL_DIR)/$(1)_$(2).time $(FORMAL_DIR)/$(1)_$(2).cpu*
	-@start=$$$$(date +%s); \
	$(SBY) -f -d $(FORMAL_DIR)/$(1)_$(2) dv/formal/$(1).sby $(2) > $(FORMAL_DIR)/$(1)_$(2).log 2>&1; \
	echo $$$$(( $$$$(date +%s) - start )) > $(FORMAL_DIR)/$(1)_$(2).time; \
	times > $(FORMAL_DIR)/$(1)_$(2).cpu; \
	sed -n 2p $(FORMAL_DIR)/$(1)_$(2).cpu | tr 'ms' '  ' | \
	  awk '{ printf "%d\n", $$$$1 * 60 + $$$$2 + $$$$3 * 60 + $$$$4 + 0.5 }' > $(FORMAL_DIR)/$(1)_$(2).cpu.new; \
	mv $(FORMAL_DIR)/$(1)_$(2).cpu.new $(FORMAL_DIR)/$(1)_$(2).cpu

formal/$(1): formal-task/$(1)/$(2)
endef
$(foreach proof,$(FORMAL_PROOFS) $(FORMAL_LONG),$(foreach task,$($(proof)_TASKS),$(eval $(call formal_task,$(proof),$(task)))))

# A task named step is the induction half of a proof whose base case is a separate bounded
# task, so it passes on a passing induction alone.
$(FORMAL_CHECKS): formal/%:
	@reason=""; times=""; \
	for task in $($*_TASKS); do \
	  log=$(FORMAL_DIR)/$*_$$task.log; \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$*_$$task/status 2>/dev/null); \
	  if [ "$$task" = step ] && grep -q 'returned pass for induction' $$log; then status=PASS; fi; \
	  times="$$times$${times:+, }$$task $$(cat $(FORMAL_DIR)/$*_$$task.time 2>/dev/null || echo ?)s"; \
	  times="$$times cpu $$(cat $(FORMAL_DIR)/$*_$$task.cpu 2>/dev/null || echo ?)s"; \
	  if [ "$$status" != PASS ]; then \
	    detail=$$(grep -m1 -o 'failed assertion [^ ]*\|unreached cover statements' $$log); \
	    reason="$$reason$${reason:+, }$$task: $${status:-ERROR}$${detail:+ $$detail}"; \
	  fi; \
	done; \
	if [ -z "$$reason" ]; then \
	  echo "PASS formal/$* ($$times)"; \
	else \
	  echo "FAIL formal/$* ($$reason; $$times)"; echo formal/$* >> $(FORMAL_DIR)/failed; \
	fi

# the mutated copy and its proof are made under the build folder
$(MUTANT_CHECKS): formal/mutant-%:
	@mkdir -p $(FORMAL_DIR)
	@python3 dv/mutants/equiv.py --build $(FORMAL_DIR)/mutants --label formal/mutant- $* || echo formal/mutant-$* >> $(FORMAL_DIR)/failed
