# Formal proofs. `formal` runs every task of FORMAL_TASKS side by side and
# fails unless each one passes. A tool error, a timeout, an unreached cover or
# an undecided induction counts as a failure.

BUILD_DIR    ?= build
FORMAL_DIR    = $(BUILD_DIR)/formal
FORMAL_SBY   ?= sby
FORMAL_JOBS  ?= 4
# Longest first, to keep the run short on few cores
FORMAL_TASKS := chmem.landed chmem.prove chmem.cover chmem.cover_landed \
  tile_acc.bmc tile_acc.drain tile_acc.cover tile_acc.forward tile_acc.forward_cover

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_TASKS)))
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-run-,$(FORMAL_TASKS))
	@python3 dv/formal/summary.py $(FORMAL_DIR) $(FORMAL_TASKS)

# One task: unit.task runs dv/formal/unit/unit.sby's task and leaves its exit
# code in unit.task.result
formal-run-%:
	@unit=$(firstword $(subst ., ,$*)); task=$(lastword $(subst ., ,$*)); \
	  $(FORMAL_SBY) -f -d $(FORMAL_DIR)/$* dv/formal/$$unit/$$unit.sby $$task \
	    > $(FORMAL_DIR)/$*.log 2>&1; \
	  echo $$? > $(FORMAL_DIR)/$*.result
