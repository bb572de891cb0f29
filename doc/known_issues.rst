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
   * - Lane utilization below 98 % for short events after long ones (``make
       test-rate``)
     - Every named rated point meets the target on the merged tree: 128 x 8, 64
       x 16 and 256 x 8 (large) at 99.4 to 99.7 %, 64 x 4, 32 x 8 and 16
       x 16 (small) at 98.6 to 99.8 % per event, lines of 1,032 outputs
       at 98.3 % (large) and 99.1 % (small), and random line lengths on
       the small build at 99.0 % or more. A short event from the skin
       that starts right behind a longer one does not: 91.7 % in events
       2 and 4 of ``top_rate_back_to_back`` (128 outputs after 256), and
       94.3 to 96.9 % in three short events of
       ``top_rate_random_large``. The next event's hold pass now runs in
       the planner's second context, so the first tile's headers lead by
       about 45 cycles, but each near-skin block of the first tile then
       waits about 52 cycles for the stepper's span conversions, which
       the steppers cannot win back while the engine takes one output
       per cycle. ``focus-behind-small`` and ``focus-behind-large`` show
       the same in the focus testbench (120 and 136 idle outputs against
       a limit of 10). In ``top_rate_random_short_small`` one event of
       194 outputs reaches 93.7 %, losing its cycles on delays and
       prefetch in a last tile of 2-output blocks. No rated event lost a
       sample. This was the third design attempt at the target, and
       these are its best figures. 16 x 32 and 32 x 24 at 60 MSPS lie
       below the cost limit and pass against their floors of 49 % and 74
       %.
   * - Short lines at three named rated points (``make test-rate-sweep``)
     - With three events back to back from the skin, 64 x 16 at 60 MSPS (large)
       stays below 98 % for lines under 256 outputs (92.5 % at 96), 256
       x 8 at 30 MSPS (large) misses at 96 outputs (96.2 %), and 16 x 16
       at 60 MSPS in RF (small) stays below 98 % for lines under 768
       outputs (97.1 % at 512, 85.8 % at 64). Most of the loss is fixed
       per event: 82 cycles in the near-skin blocks of the first tile at
       16 x 16, and the waits of a 32-output last tile at 96 outputs.
       128 x 8, 64 x 4 and 32 x 8 at 60 MSPS meet 98 % from 64 outputs.
   * - Rated point 32 x 32 at 60 MSPS in RF below 98 % (``make test-rate``)
     - ``top_rate_32x32_60`` and ``top_rate_32x32_60_accumulate`` (large, 2
       KiB-aligned lines, latency 480) reach 97.9 %. Every line is bit-
       exact and no sample is lost. Each event of 1,024 outputs waits
       about 116 cycles on delays, most of them in the near-skin blocks
       of its first tile, and about 58 on prefetch.
   * - Long runs of short blocks can hold the engine on weights (``make run-
       apod_runs_large run-apod_runs_small``)
     - The apodization generator plans a block in 32 cycles (large) or 8
       (small) and holds up to eight planned blocks, so a last tile of
       up to eight short blocks behind full tiles never waits
       (``apod_short_*``). A last tile of sixteen 2-output blocks waits
       241 (large) and 49 (small) cycles, and single-tile lines back to
       back wait up to 217 and 49 cycles per event. No rated case shows
       a weight wait.
   * - Dense focusing blocks with many anchor centres
     - A block whose near pairs have many different closest points (phased
       lines from the array centre, a virtual apex) needs up to 23
       anchor rounds, extra beam terms and up to 64 spans, and the
       engine can wait on it. An event with one block per tile waits
       about one evaluation latency per block for its anchor row. No
       rated case measures either.
   * - Large top misses 480 MHz by 3.8 ps (``make synth SYN_BUILD=large``)
     - The large top was synthesized flat on this tree, alone on the machine,
       in 4 minutes: 3,979,593 cells, 798,967 registers and 423 macros.
       The worst path after repair runs from ``p5_reg`` to ``a3_reg`` in
       a focusing converter (``dwd_focus_convert``), a 60-bit add, at
       -3.8 ps. The unit alone meets by +3.8 ps, so the flat build
       places it worse. The converter's sums were not split further in
       this round, and the large top was not laid out. The earlier
       hierarchical run (-27.4 ps on unit port shares) is superseded.
   * - Thin timing margins of units alone (``make synth SYN_TOP=dwd_focus``,
       ``SYN_TOP=dwd_apod``)
     - ``dwd_focus`` meets 480 MHz by +3.8 ps (large) and +2.8 ps (small), the
       worst small path in the pool's multiplier. ``dwd_apod`` large
       meets by +0.8 ps on the pair pipeline's acceptance product.
   * - Layout not repeated on this tree (``make pnr-units PNR_BUILD=small``)
     - Only ``dwd_dma`` was laid out on this tree: every net routed, no router
       DRC violation, setup +174.0 ps and hold +74.2 ps at WC, setup
       +871.0 ps and hold +26.1 ps at BC, and the routed netlist proved
       equal. The other routed units come from earlier trees, before the
       focusing, apodization, window bank and sequencer changes, and
       were each proved equal to the sources they were built from.
       ``dwd_apod_stepper`` and ``dwd_delay_stepper`` have no submodules
       to split along and were not laid out, nor were the two new
       planner modules. The glue logic of split units and the whole
       large build are synthesized and timed only.
   * - Unit synthesis figures from several trees (``make synth-units``)
     - Each unit was synthesized from the tree of its own time during the last
       changes (``syn/README.rst`` says which).
   * - CI run time on a two-core machine
     - With coverage in CI, ``.ci/run`` took 36 minutes on 8 loaded cores. From
       the processor times of its parts it would take about 50 to 55
       minutes on 2 cores, over the half-hour aim.
   * - Abort in the cycles before a fetch's request
     - Whether an event is live at an abort is judged at the top level from the
       descriptor request on the bus. An abort in the few cycles between
       a fetch's internal start and its request is checked by the
       sequencer testbench only, and ``top_abort_after_completion`` can
       land there or not depending on timing.
   * - ``phantom_phased_diverging_10``: -35.2 dB against exact delays
       (``make phantom-top``)
     - Below the -36 dB target. Delay rounding alone with ideal
       interpolation gives -35.9 dB, so no FIR table can meet it. The
       rounding errors of neighbouring channels are uncorrelated (0.001), the
       echo is centred exactly at fs/4, and the linear plane-wave phantom
       with the same spectrum reaches -45.6 dB from rounding alone. The limit
       is the 1/16-sample delay step for this geometry, so two requirements
       conflict here.
   * - ``phantom_linear_plane_steered_60`` meets -36 dB by 0.3 dB
     - Delay rounding alone gives -36.4 dB for this case.
   * - Phantom delays scored on the model
     - The delays of a phantom run are not visible at the block's ports, so
       ``delay_accuracy.py`` scores the model's delays. The model's lines
       equal the RTL's bit for bit.
   * - Large-build top cases run without bound checkers, except four
     - Bound checkers make the simulator fall back to a far slower program.
       Every case runs with the checkers on the small build, and
       ``top_plane_rf``, ``top_abort``, ``top_reset_mid`` and ``top_overrun``
       run with them on the large build. The large rated cases bind the
       utilization monitor alone.
   * - Envelope draws stay away from the rating bounds
     - ``top_envelope_*`` rate every drawn event by the lag formula of
       ``envelope.rst`` and keep the output bandwidth at 80 % of what back
       pressure leaves of the bus. A draw near a bound is drawn again rather
       than tested.
   * - Stale tracker state at the top level
     - ``top_stale_tracker_invalid`` and ``top_stale_tracker_missed`` pass,
       and the channel-memory testbench drives a refill in the cycle of the
       fire. The ports do not show whether the first refill of the top-level
       cases came before the new capture began.
   * - Proof harness limits (``make formal``)
     - The accumulator harness models 2 of the beam unit's 8 pipeline stages,
       and its front model is not itself proved against the beam unit
       (its effect on the accumulator input is checked by SVA at the top
       level). The tracker covers run on lane 5 only.
   * - Stale near results after a drop in the hold pass
     - If an event is dropped during its hold pass and its tag comes back
       within the pool latency of about 94 cycles, stale near results
       could be counted as rows of the new event. Found by reading. No
       case reaches it.
   * - Modules slightly over 600 lines of logic
     - ``dwd_apod.v`` (656 lines of logic), ``dwd_dma.v`` (643) and
       ``dwd_window_bank.v`` (620) are slightly over the guide of about 600.
       They were left whole to keep mutant rows on their lines.
