# Formal proofs: bounded runs in `formal`, unbounded attempts in `formal-prove`

BUILD_DIR    ?= build
FORMAL_DIR    = $(BUILD_DIR)/formal
FORMAL_SBY   ?= sby
FORMAL_TASKS := tile_acc:bmc tile_acc:drain chmem:bmc chmem:rest chmem:landed
FORMAL_FULL  := tile_acc:prove chmem:prove

# Runs every unit:task given, keeps its log, and fails if any did not pass.
# A tool error, a timeout or an unknown result counts as a failure.
define formal_run
	@mkdir -p $(FORMAL_DIR)
	@status=0; for job in $(1); do \
	  unit=$${job%%:*}; task=$${job##*:}; \
	  log=$(FORMAL_DIR)/$${unit}_$${task}.log; \
	  if $(FORMAL_SBY) -f -d $(FORMAL_DIR)/$${unit}_$${task} dv/formal/$${unit}/$${unit}.sby $${task} \
	      > $$log 2>&1; then \
	    echo "formal $$job pass"; \
	  else \
	    echo "formal $$job FAIL, log $$log"; \
	    grep -E "summary: +(failed assertion|engine_0)|ERROR" $$log | head -n 5; \
	    status=1; \
	  fi; \
	done; exit $$status
endef

.PHONY: formal formal-prove

formal:
	$(call formal_run,$(FORMAL_TASKS))

formal-prove:
	$(call formal_run,$(FORMAL_FULL))
