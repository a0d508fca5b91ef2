FORMAL_DIR  = $(BUILD)/formal
SBY        := sby

# proofs and the tasks of their .sby files, every task must pass
FORMAL_PROOFS := sched xbar obuf_space fifo async_fifo port_reset tsel_gate resv_walk

sched_TASKS      := base step cover
xbar_TASKS       := prove cover
obuf_space_TASKS := base cover
fifo_TASKS       := prove cover
async_fifo_TASKS := rx_bmc tx_bmc rx_cover
port_reset_TASKS := prove cover
tsel_gate_TASKS  := base model cover
resv_walk_TASKS  := base cover

FORMAL_CHECKS := $(addprefix formal/,$(FORMAL_PROOFS))

.PHONY: formal $(FORMAL_CHECKS)

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/failed
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j2 $(FORMAL_CHECKS)
	@if [ -s $(FORMAL_DIR)/failed ]; then \
	  echo "failed: $$(tr '\n' ' ' < $(FORMAL_DIR)/failed)"; rm -f $(FORMAL_DIR)/failed; exit 1; \
	fi

# The tasks of a proof run side by side. A task named step is the induction half of a proof
# whose base case is a separate bounded task, so it passes on a passing induction alone.
$(FORMAL_CHECKS): formal/%:
	@mkdir -p $(FORMAL_DIR)
	@for task in $($*_TASKS); do \
	  rm -rf $(FORMAL_DIR)/$*_$$task; \
	  $(SBY) -f -d $(FORMAL_DIR)/$*_$$task dv/formal/$*.sby $$task > $(FORMAL_DIR)/$*_$$task.log 2>&1 & \
	done; wait
	@reason=""; \
	for task in $($*_TASKS); do \
	  log=$(FORMAL_DIR)/$*_$$task.log; \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$*_$$task/status 2>/dev/null); \
	  if [ "$$task" = step ] && grep -q 'returned pass for induction' $$log; then status=PASS; fi; \
	  if [ "$$status" != PASS ]; then \
	    detail=$$(grep -m1 -o 'failed assertion [^ ]*\|unreached cover statements' $$log); \
	    reason="$$reason$${reason:+, }$$task: $${status:-ERROR}$${detail:+ $$detail}"; \
	  fi; \
	done; \
	if [ -z "$$reason" ]; then \
	  echo "PASS formal/$*"; \
	else \
	  echo "FAIL formal/$* ($$reason)"; echo formal/$* >> $(FORMAL_DIR)/failed; \
	fi
