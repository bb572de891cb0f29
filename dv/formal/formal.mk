# Formal proofs. `formal` runs every task of FORMAL_TASKS side by side and
# fails unless each one passes. A tool error, a timeout, an unreached cover, an
# undecided induction and a missing or unreadable result all count as failures.

BUILD_DIR       ?= build
FORMAL_DIR       = $(BUILD_DIR)/formal
FORMAL_SBY      ?= sby
# Up to four tasks at once. With four the run already ends with chmem.prove,
# the longest task, so more slots would not shorten it.
FORMAL_JOBS     ?= $(shell n=$$(nproc 2>/dev/null || echo 2); echo $$(( n < 4 ? n : 4 )))
# Wall-clock limit of one task, in seconds
FORMAL_TIMEOUT  ?= 900
# Longest first, to keep the run short on few cores
FORMAL_TASKS := chmem.prove chmem.landed chmem.cover chmem.cover_landed \
  tile_acc.prove tile_acc.cover tile_acc.drain tile_acc.forward tile_acc.forward_cover dma.hold dma.hold_cover \
  convert.stage3 convert.stage7_x1 convert.stage7_x4 convert.stage4 convert.stage8 \
  convert.stage7_x5 convert.stage1 convert.stage2_side convert.stage5 convert.stage6 \
  convert.stage7_side convert.stage9

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(addprefix $(FORMAL_DIR)/,$(FORMAL_TASKS)) \
	  $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_TASKS)))
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-run-,$(FORMAL_TASKS))
	@python3 dv/formal/summary.py $(FORMAL_DIR) $(FORMAL_TASKS)

# One task: unit.task runs dv/formal/unit/unit.sby's task and leaves its exit
# code in unit.task.result. A task stopped by the time limit exits 124.
formal-run-%:
	@unit=$(firstword $(subst ., ,$*)); task=$(lastword $(subst ., ,$*)); \
	  timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f -d $(FORMAL_DIR)/$* dv/formal/$$unit/$$unit.sby $$task \
	    > $(FORMAL_DIR)/$*.log 2>&1; \
	  echo $$? > $(FORMAL_DIR)/$*.result
