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
   * - Lane utilization below 98 % in two rated cases with short blocks (``make
       test-rate``)
     - Span conversion now runs ahead of the steppers, and every named rated
       point, the tails, long and short events back to back, random
       lengths on the large build, 32 x 32 at 60 MSPS and the new
       phased-sector and virtual-apex scans meet the target. Two events do
       not. In ``top_rate_random_short_small`` one event of 194 outputs, whose
       last tile holds 2-output blocks, reaches 96.8 %, waiting 46 cycles
       for prefetch and 6 for delays in that tile. Every block costs each
       span converter one conversion per lane whatever its length (16 large,
       8 small), and the window bank's two-ahead prefetch cannot hide the
       windows of blocks that come faster than that. In
       ``top_rate_back_to_back_256x8_30`` an event of 72 outputs right
       behind another reaches 76.5 %. Its last tile holds sixteen 8-output
       blocks, each of which still needs its anchor rounds (about 34 pool
       cycles at 16 lanes) against 8 engine cycles, while the next event's
       hold pass shares the pool. ``focus-behind-*`` idles 36 outputs
       against a limit of 10, because a unit with five near pairs has about
       66 spans to convert against 62 cycles of lead. No rated event lost a
       sample. This was the last design attempt at the target for this
       release, and these are its best figures.
   * - Long runs of short blocks can hold the engine on weights (``make run-
       apod_runs_large run-apod_runs_small``)
     - The apodization planner works out every pair of a block, four pairs per
       cycle, because the activity mask needs the anchor weights, acceptance
       sums and aperture bounds of every pair whatever the block's length.
       So a block costs 32 cycles (large) or 8 (small), and up to eight
       planned blocks are held. A last tile of up to eight short blocks
       behind full tiles never waits (``apod_short_*``). A last tile of
       sixteen 2-output blocks waits 241 (large) and 49 (small) cycles, and
       single-tile lines back to back wait up to 217 and 49 cycles per
       event. Making the cost scale with the block's outputs was not done:
       sixteen plan slots or eight pair pipelines cost about 100,000 cells
       each in the large build and still leave the single-tile lines
       waiting. No rated case shows a weight wait.
   * - Densest near blocks of the focusing study wait (``make
       run-focus-near-most-large run-focus-near-most-small``)
     - In the study's densest geometry (a phased array with a diverging
       transmit at 10 MSPS, a line at -45 degrees) every lane of a beam
       unit is near in two first-tile blocks, with up to 269 spans (147
       small) in one unit and block. The near-span store holds the extra
       spans of up to four near pairs per unit and block, which covers 63 %
       of the study's near unit-blocks, and one converter per unit cannot
       turn that many spans in a block anyway. The event idles 1,028
       outputs (large) and 1,111 (small) against bounds of 20 and 81. Rated
       scans with dense blocks (``top_rate_sector_*``,
       ``top_rate_apex_crossing_*``) meet 98 %.
   * - Large top misses 480 MHz by 57.7 ps (``make synth SYN_BUILD=large``)
     - The large top was synthesized flat three times, alone on the machine
       (the last run took 4.4 minutes on eight threads). The first run missed by 31.9 ps in the
       DMA's compounding add, where the half select fanned out ahead of the
       carry chains, and the add was changed to work on both halves before
       the select. The second missed by 99.2 ps on a control cone of the
       focusing planner (``round_reg`` to the issue stage's ``issue_dx``),
       and the planner now looks up the next lane's positions a cycle ahead.
       The third, on the release tree (4,651,248 cells, 953,800 registers,
       423 macros), misses by 57.7 ps, from the DMA stage's
       ``word_lower_reg`` through a 32-bit add into the beat FIFO's storage.
       Flat synthesis shares the eight adders of a word between its two
       halves again and puts the half select in front of them, which it did
       not do with the DMA alone (+44.2 ps). Registering the beat ahead of
       the FIFO, or the sums of the word, would take the FIFO's write
       decoding (about 190 ps) off the path. This is the best figure after
       the attempts allowed for this release. The large top was not laid
       out.
   * - Thin timing margins of units alone (``make synth-units``)
     - On the release tree ``dwd_focus`` meets 480 MHz alone by +0.5 ps
       (large) and +2.3 ps (small), and ``dwd_beam_unit`` and ``dwd_ingest``
       by +1.6 and +1.8 ps (large) and +4.2 and +0.4 ps (small). The flat
       small top meets by +21.0 ps.
   * - Channel memory misses setup after layout by 47.8 ps (``make pnr-units
       PNR_BUILD=small``)
     - Every unit of the small build was laid out on the release tree in one
       run. All nets are routed with no router DRC violation, all 26 routed
       netlists are proved equal to their RTL, and 25 units meet setup and
       hold at both corners. ``dwd_chmem`` misses setup at WC by 47.8 ps on a
       path from its input port ``rq_group`` (30 % input delay) to the
       tracker, on which the router put about 300 ps of hold buffers because
       the clock tree's latency exceeds the port's 5 % minimum delay. In the
       block the port is driven by a register of the window bank on the same
       clock tree. Two earlier layouts of the unit (40 % and 60 %
       utilization) gave -129.9 ps and +40.1 ps, and this is the figure of
       the release tree. The glue logic of split units and the whole large
       build are synthesized and timed only.
   * - CI run time on a two-core machine
     - ``.ci/run`` took 27.8 minutes on a clean clone on 8 cores, 19.0 of them
       in ``make test``. The tree before the release used 126 minutes of
       processor time for 21.9 minutes on 8 cores, about 65 minutes on 2
       cores, and the release tree's run is about a quarter longer, so a
       two-core machine would take well over the half-hour aim. The
       top-level cases on the large coverage build are the longest part.
   * - Abort just before a status write (``top_edge_abort_status_ahead``)
     - An abort leaves alone an event whose status write has been issued,
       from the first cycle its AWVALID shows (``interface.rst``). The
       sequencer fixes the status record two cycles before that, so an abort
       that takes effect one or two cycles before the first AWVALID leaves
       the event DONE without ABORTED, where the interface asks for ABORTED.
       The event's lines are complete and its record is consistent, so only
       the flag differs. An abort three or more cycles earlier, and one in
       the AWVALID cycle or later, follow the interface (``_write``,
       ``_issue``). With other writes queued on the bus the window may be
       longer, which was not probed. ``top_edge_abort_status_ahead`` fails on
       both builds.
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
   * - Range edges not reached at the top level
     - The ``top_edge_*`` cases cover one-output lines, IQ lines across
       2 KiB boundaries, a single unmuted channel, a set of 12 compounding
       events, a two-slot ring, single-sample captures, the cost rule at
       its limit, heavy write back pressure, the delay adjust and start hold
       at their ends and the scale and gain extremes. Not reached: saturation
       of a 32-bit accumulated sum (about 256 accumulations near full scale,
       while a set always starts by replacing memory), tables rewritten
       between frames (the testbench loads them once), ring addresses near
       the top of the 40-bit space, and IQ lines of 16,384 outputs, which are
       too long for CI.
   * - Proof harness limits (``make formal``)
     - The accumulator harness models 2 of the beam unit's 8 pipeline stages,
       and its front model is not itself proved against the beam unit
       (its effect on the accumulator input is checked by SVA at the top
       level). The tracker covers run on lane 5 only.
   * - A dropped tag comes back a little later than the pool latency
     - After a drop the tag is taken again 97 to 117 cycles later in the
       focus testbench's drop cases (159 cycles, large, when the event ahead
       is still in the planner's second context), against a pool latency of
       94 cycles. The rounds left in the block being planned are closed at
       one per cycle and blocks left in the block queue go to the steppers
       at one per cycle. An event on another tag is not held. The
       apodization generator takes a returning tag 26 cycles after its drop.
   * - Drop landings of the hold-pass cases are checked by class
     - ``top_abort_hold_pass*`` and ``top_overrun_hold_pass`` state with
       ``drop_landing`` where their drops must land, and the drop monitor
       fails them otherwise. It checks classes (evaluations in the pool,
       rows in a planner context, the tag's own or another tag's hold pass,
       the current event, work downstream), not the cycle within a pass.
       The overrun drop lands with no evaluation of its tag in the pool, and
       on the large build after the hold pass has issued its last
       evaluation. A drop whose own pool results are in flight during
       another event's hold pass is reached on the small build only.
   * - Descriptor-to-fire distance tested after a ring start only
     - A fire binds to an event from the third cycle after the last beat of
       its descriptor (``interface.rst``), and an earlier fire goes into
       debt. ``top_fire_after_descriptor_*`` test the distance for the first
       descriptor after a ring start. A descriptor fetched late behind a full
       event table, and a stop or halt between such a fire and the end of
       the fetch, are not tested.
   * - Split modules proved through their netlists
     - ``dwd_window_header``, ``dwd_dma_events`` and ``dwd_apod_walk`` were
       moved out of their units with no change in logic. The split window
       bank was proved equal to the old RTL. For ``dwd_dma`` and
       ``dwd_apod`` that proof ended undecided after 25 and 50 minutes, and
       the netlists synthesized from the old and the new RTL were proved
       equal to each other instead. Their unit and top-level tests give the
       same results as before.
   * - Retimed span converter proved stage by stage except five carry-save
       sums (``make formal``)
     - ``make formal`` proves the retimed ``dwd_focus_convert`` equal to the
       previous converter stage by stage, assuming the carry-save sums of
       ``a3``, ``a4`` and ``a5`` (stage 2) and of ``x2`` and ``x3`` (stage
       7). Those five gave no answer within 2.5 to 22 minutes and are left
       out of the task list, and every difference output depends on at least
       one of them. They are checked only by the 22 million random cycles run
       side by side with the previous converter and by ``focus_convert``.
