Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found by reasoning. Each item names the make target or case
that shows it, where there is one.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - item
     - reason
   * - Lane utilization below 98 % at rated points with lines from the skin
       (``make test-rate``)
     - The first tile of a line near the skin uses 13 anchors per pair
       (``focusing.rst``), and the planner needs about 221 cycles (large) or
       117 (small) per first-tile block against a 64-cycle engine block. At
       1,024-output lines this costs 8 to 17 % of the event: 64 x 4 at
       60 MSPS (small) reaches 89.7 %, of which 837 idle cycles wait for
       delays and 84 for prefetches, and 16 x 16 at 60 MSPS (small, 512
       outputs) reaches 81.9 %. The rated cases are kept as they are and run
       outside CI because of their run time. Not every rated case has been
       run since the last window bank change.
   * - Idle engine between events
     - The focusing generator takes one event at a time, so the next event's
       first block header comes about 390 cycles after the previous event's
       last output, plus the first-tile anchors. This falls between events,
       outside the utilization window, but it lowers throughput for short
       lines.
   * - ``dwd_focus`` misses 480 MHz at the slow corner by 66 ps
       (``make synth SYN_TOP=dwd_focus``, layout estimate)
     - Two attempts on the divider's trial-subtract stage (non-restoring
       steps, a carry-select split) did not beat the original. The best
       figure is -66 ps. The fix is a carry-save remainder or two cycles per
       quotient bit.
   * - Full ``dwd_top`` not synthesized, no layout beyond one unit
     - ``make synth`` ran unit by unit (every unit but ``dwd_focus`` meets
       timing). ``make pnr`` took ``dwd_seq`` (small build) to global route
       only. Detailed route, DRC, equivalence of routed netlists and
       gate-level simulation are not run.
   * - Coverage not measured (``make coverage``)
     - The coverage build of the full top under Verilator compiles, but every
       run stops in the first cycle on the AXI master checker's
       ``quiet_in_reset`` assertion, whose ``$past`` sees the random start
       value before the first clock edge under Verilator (the simulator's
       runs pass it). The target and its report exist, but no figure is
       claimed, and coverage is not in CI.
   * - Mutants not in CI (``make mutants``)
     - All 30 rows are drawn and each was killed or proved equivalent when
       run per unit. The table has not been run in one go, and its run time
       on two cores would push CI past half an hour, so the target runs
       outside CI for now.
   * - Unbounded proofs undecided (``make formal-prove``)
     - The tile accumulator and tracker properties pass bounded runs (depths
       in ``dv/formal/``). PDR and k-induction did not close in two minutes.
       The overwrite properties are vacuous at the bounded depth and are
       checked in simulation only.
   * - RF accuracy not scored on the phased-array phantoms
       (``make phantom-top``)
     - Six of the eight phantom cases ran through the testbench and were
       scored on the RTL's lines (all targets met). The two phased-array
       cases take longest and had not finished, so the phased array is
       scored on the reference model only, and the phantom runs are not in
       CI.
   * - ``phantom_phased_diverging_10``: -34.8 dB against exact delays, on
       the reference model
     - Below the -36 dB target. The delay rounding alone gives -35.9 dB for
       this case, so the miss comes from the 1/16-sample delay step at
       10 MSPS, not from the datapath.
   * - Large-build top cases run without bound checkers, except four
     - Bound checkers make the simulator fall back to a far slower program.
       Every case runs with the checkers on the small build, and
       ``top_plane_rf``, ``top_abort``, ``top_reset_mid`` and ``top_overrun``
       run with them on the large build.
   * - Stale tracker state after three captureless events
     - By reasoning, not by test: if the three events between two uses of
       one tag capture nothing (INVALID or MISSED), ``landed_tag`` still
       names the tag from its old capture until the new ``cap_begin``. The
       focusing generator's start-up delay keeps the window bank from asking
       that early in practice.
   * - ``dwd_seq.v`` has 611 lines of logic
     - Slightly over the guide of about 600. Left as it is to keep mutant
       rows on their lines.
