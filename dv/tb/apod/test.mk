# Apodization generator testbench: the events of apod_events.case against the
# bit-exact model, on both builds with a random register start state

RTL_DIR      ?= rtl
APOD_SOURCES  = $(addprefix $(RTL_DIR)/,dwd_ram_1r1w.v dwd_apod_conv.v dwd_apod_recip.v \
  dwd_apod_bit_length.v dwd_apod_beam.v dwd_apod_tx.v dwd_apod_beam_sets.v dwd_apod_pair.v \
  dwd_apod_stepper.v dwd_apod_tables.v dwd_apod_walk.v dwd_apod.v) dv/checkers/dwd_apod_checker.sv dv/tb/apod/tb_apod.sv
APOD_MODULES := dwd_apod_conv dwd_apod_recip dwd_apod_beam dwd_apod_tx dwd_apod_beam_sets dwd_apod_pair \
  dwd_apod_stepper dwd_apod_tables dwd_apod_walk
APOD_CASE    := dv/tests/cases/apod_events.case

UNIT_TESTS += apod_large apod_small apod_overlap_large apod_overlap_small apod_abandon_large \
  apod_abandon_small

# The expected vectors are written by the model into the test's folder first:
# test name, build, testbench arguments
define APOD_RUN
	$(call run_test,$(1),rm -rf $(BUILD_DIR)/$(1) && \
	  python3 dv/scripts/apod_study.py --lanes $(LANES_$(2)) --units $(UNITS_$(2)) \
	    --case $(or $(4),$(APOD_CASE)) --vectors $(BUILD_DIR)/$(1) && \
	  $(SIM) $(call SIM_SEED,$(SEED)) $(call SIM_RANDOM_STATE,$(SEED),dwd_apod) \
	    $(addprefix --two-state-module ,$(APOD_MODULES)) -I$(RTL_DIR)/include $(APOD_SOURCES) \
	    --top tb_apod -GLANES=$(LANES_$(2)) -GUNITS=$(UNITS_$(2)) +dir=$(BUILD_DIR)/$(1) $(3))
endef

run-apod_%:
	$(call APOD_RUN,apod_$*,$*,)

# The same events with one more drop, eight cycles after the header of
# steady_next, while the last pairs of steady are still in the pair
# pipelines: of steady itself (overlap) or of steady_next (abandon)
APOD_OVERLAP_ARGS := +overlap_event=14 +overlap_delay=8

run-apod_overlap_%:
	$(call APOD_RUN,apod_overlap_$*,$*,$(APOD_OVERLAP_ARGS) +overlap_previous)

run-apod_abandon_%:
	$(call APOD_RUN,apod_abandon_$*,$*,$(APOD_OVERLAP_ARGS))

# Runs of short blocks without back pressure: last tiles of long lines
# at most eight blocks a tile (short), and longer runs (runs)
UNIT_TESTS += apod_short_large apod_short_small apod_runs_large apod_runs_small

run-apod_short_%:
	$(call APOD_RUN,apod_short_$*,$*,,dv/tests/cases/apod_short.case)

run-apod_runs_%:
	$(call APOD_RUN,apod_runs_$*,$*,,dv/tests/cases/apod_runs.case)

# Drops whose tag the next event takes again as soon as the generator allows
UNIT_TESTS += apod_reuse_large apod_reuse_small

run-apod_reuse_%:
	$(call APOD_RUN,apod_reuse_$*,$*,+keep_tables +vector_slots=3,dv/tests/cases/apod_reuse.case)

# Transmit model 3 events: transmit weights at every output, beams that leave
# a block for lack of transmit weight, both table banks, one and 32 lines per
# event, a sector with growing line spacing and random model 3 fields
UNIT_TESTS += apod_rtb_large apod_rtb_small

run-apod_rtb_%:
	$(call APOD_RUN,apod_rtb_$*,$*,,dv/tests/cases/apod_rtb.case)

# The short-block runs in transmit model 3, whose idle cycles must not exceed
# those of apod_runs
UNIT_TESTS += apod_runs_rtb_large apod_runs_rtb_small

run-apod_runs_rtb_%:
	$(call APOD_RUN,apod_runs_rtb_$*,$*,,dv/tests/cases/apod_runs_rtb.case)

# Drops at every cycle offset from 0 to 28 after the last beam read of a row,
# the first row or the event's last, each followed at once by an event with
# other beams on the same tag, in models 0 to 2 and in transmit model 3. The
# held sweeps drop with the next event already held, which then starts on the
# freed beam sets while the dropped items are still in the pipelines.
UNIT_TESTS += apod_sweep_large apod_sweep_small apod_sweep_end_large apod_sweep_end_small \
  apod_sweep_rtb_large apod_sweep_rtb_small apod_sweep_rtb_end_large apod_sweep_rtb_end_small \
  apod_sweep_held_large apod_sweep_held_small apod_sweep_held_rtb_large apod_sweep_held_rtb_small

APOD_SWEEP_ARGS := +keep_tables +vector_slots=3

run-apod_sweep_%:
	$(call APOD_RUN,apod_sweep_$*,$*,$(APOD_SWEEP_ARGS),dv/tests/cases/apod_sweep.case)

run-apod_sweep_end_%:
	$(call APOD_RUN,apod_sweep_end_$*,$*,$(APOD_SWEEP_ARGS),dv/tests/cases/apod_sweep_end.case)

run-apod_sweep_rtb_%:
	$(call APOD_RUN,apod_sweep_rtb_$*,$*,$(APOD_SWEEP_ARGS),dv/tests/cases/apod_sweep_rtb.case)

run-apod_sweep_rtb_end_%:
	$(call APOD_RUN,apod_sweep_rtb_end_$*,$*,$(APOD_SWEEP_ARGS),dv/tests/cases/apod_sweep_rtb_end.case)

run-apod_sweep_held_%:
	$(call APOD_RUN,apod_sweep_held_$*,$*,$(APOD_SWEEP_ARGS),dv/tests/cases/apod_sweep_held.case)

run-apod_sweep_held_rtb_%:
	$(call APOD_RUN,apod_sweep_held_rtb_$*,$*,$(APOD_SWEEP_ARGS),dv/tests/cases/apod_sweep_held_rtb.case)

# Resets of one cycle during and after the first beam walk of an event
UNIT_TESTS += apod_reset_walk_large apod_reset_walk_small

run-apod_reset_walk_%:
	$(call APOD_RUN,apod_reset_walk_$*,$*,,dv/tests/cases/apod_reset_walk.case)
