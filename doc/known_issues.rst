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
   * - The flat small top meets 480 MHz by only +10 ps (``make synth
       SYN_TOP=dwd_top SYN_BUILD=small``)
     - The whole-top estimate of the flat small top is +10 ps, from the
       header's slope register into the bound sums of the apodization beam
       pipeline, against +44 ps on the tree without the DMA's push registers
       and the beam sets' input registers, which the large top needs to meet
       480 MHz. Summing drift and slope a stage earlier raised the small top
       to +40 ps but moved the large top to a 43 ps miss, and shifting the IQ
       demodulator's slices in place of its slice select then left the large
       top 25 ps short and the small top 1 ps short. Each change moved the
       worst whole-top path to logic it did not touch, so neither is kept.
       The flat large top meets by +54 ps.
   * - Thin timing margins (``make synth-units``, ``make synth``)
     - Several units meet 480 MHz alone by less than 10 ps: ``dwd_focus``
       (+0.3 ps large, +0.6 small), ``dwd_beam_unit`` (+1.9 large, +0.2
       small), ``dwd_window_bank`` small (+0.5), ``dwd_regs`` large (+0.5),
       ``dwd_dma`` (+5.7 large, +8.9 small), ``dwd_seq`` large (+8.7) and
       ``dwd_ingest`` large (+9.9), in ``syn/README.rst``. Synthesis spends
       the spare time of every path on area, so a change in one unit moves
       the worst path of a flat top by tens of ps either way.
   * - Abort in the cycles before a fetch's request
     - Whether an event is live at an abort is judged at the top level from the
       descriptor request on the bus. An abort in the cycles between a
       fetch's internal start and its request (at most 3, plus any cycle in
       which the read address channel is stalled, as ``interface.rst``
       gives) is checked by the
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
   * - Large-build top cases in ``make test`` run without bound checkers,
       except eight
     - Bound checkers make the simulator fall back to a far slower program,
       and the large coverage build runs about fifteen times as slow as the
       simulator's bare build. In ``make test`` only ``top_plane_rf``,
       ``top_abort``, ``top_reset_mid``, ``top_overrun``,
       ``top_apod_window_ramp``, ``top_apod_window_random``,
       ``top_reset_mid_one_cycle`` and ``top_invalid_beams_first`` bind every
       checker on the large build, the rated cases bind the utilization
       monitor alone and the ``drop_landing`` cases the drop monitor alone,
       and no line, branch or cover-point coverage of the large build is
       counted in CI. ``make coverage`` runs every large case with every
       checker outside CI. On this tree every large case passed there except
       the listed ``top_compound_inflight_large``. ``make
       test-top-checked-large`` runs the same cases on the simulator's build
       with every checker.
   * - The release comparison covers 54 of 246 runs only in part (``make
       release-compare``)
     - The testbench times some fires against the block's progress. This
       tree's RTL has other cycle timing than the release (two more drain
       cycles per event, a cycle more in the apodization beam pipeline and
       before a burst may start, among others), and the random back pressure
       then draws differently, so in 54 runs a fire falls on another sample and
       from there the two runs capture different data. Those runs are
       compared only up to that fire, which for ``top_apb`` is its first.
       Lines and status records of ABORTED and OVERRUN events, and the
       STATUS reads after an abort that wait for no live event, depend on
       timing and are not compared. A testbench option that replays one
       run's fires in the other would close most of this.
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
   * - Retrospective transmit focusing at 60 MSPS: passes wider than the
       lane window (design review W1)
     - Away from the focal zone a 60 MSPS pass of 8 lines 0.3 mm apart
       spreads over 26 to 46 samples, past the lane window's 24, and such an
       event flags SPREAD and loses the contributions beyond the window
       (``top_rtb_spread_flagged`` checks the count against the model). The
       rated RTB frames use passes that fit, and ``make run-rtb-study``
       fails if one does not (widest 23 samples, ``top_rate_rtb_64x16_60``).
       The outer lines of an
       event depart from an ideal virtual source by 1 to 6.6 wavelengths at
       5 MHz (``focusing.rst``), and what that does to a compounded image is
       measured only by the lateral width of ``make phantom-rtb``.
   * - Model 3 events start later
     - The first-tile hold pass of a model 3 event waits about 130 cycles
       more than a model 1 event for its probes, zone search and offsets
       (505 against 376 cycles to the first header for four passes small,
       679 against 555 large), and the first transmit weight of a model 3
       event comes 18 cycles later. Back-to-back model 3 events of a few
       groups were measured only by the rated RTB frames and their short
       versions.
   * - Transmit model flag read beside the beam sets' input registers
     - The beam sets register every beam item before the beam and transmit
       weight pipelines, but take the event's transmit model flag
       (``tx_virtual``) unregistered, a cycle after the item was fed. This
       is sound because the flag changes only in an event's header cycle,
       when no item of the walk sits in the input registers (the walk is
       idle then, or was stopped by a drop whose items are discarded). A
       change to the walk that feeds items into that cycle would break it.
       Found by reading the RTL. No test aims at it.
   * - The beam units' drain is two cycles longer
     - Every event's outputs leave the beam unit two cycles later than in
       release 1.0, because the drain weight multiply is always in the path,
       and its input skid register costs one idle cycle after each stall of
       the IQ demodulator. Output data are bit-identical. Every rated case
       was run again on this tree (``make test-rate``, figures in the README).
   * - Transmit window table in flops
     - Table 6 is two RAMs of exactly 4,096 bits per bank pair, which the RAM
       wrapper keeps in flops (8,192 of the apodization generator's new
       registers in the small build).
   * - Transmit model 3 limits rest on validation
     - The focusing generator does not guard ``du <= 0`` or a direction
       longer than one. Validation makes such an event INVALID. The 8-degree
       limit is the number 1063283884 (``du`` in Q30), which is about
       cos 8.0065 degrees.
   * - The write-after-write hold is proved on the send queues only (``make
       formal``)
     - ``dma.hold`` proves the hold by induction on the DMA's send queues
       and hazard compare at 2 slots and 2-bit block numbers, and the same
       proof passes at 4 slots outside ``make formal``. The slot table, the
       event bookkeeping and the outstanding write table are free inputs
       under rules that the rest of the DMA keeps. The DMA checker checks
       most of those rules in simulation, among them that a slot is queued
       once, complete and with the fields of the slot table, but not that a
       slot keeps its fields for the whole time it is allocated, or that a
       new outstanding write comes from the send register. The hold on compounding reads is
       not proved. The hold and the queue invariants are also checked by the
       DMA checker's concurrent assertions in every ``dma_*`` test, in the
       small build's top-level runs of ``make test`` and in the large
       build's runs with every checker.
   * - ``dma_drop_together_large``, ``dma_drop_together_small``: a dropped
       event's last words taken by the next event on its tag (``make
       run-dma_drop_together_small``)
     - When an event is dropped in the cycle in which every unit's last
       output is taken (up to 3 cycles later on the large build), the DMA
       reports ``lines_done`` for it while words of it are still on their
       way into staging. An event accepted on the same tag right after that
       takes those words as its own: one burst writes the dropped event's
       samples into the new event's line, its line count runs past its
       beams, and it never completes. The DMA testbench accepts the next
       event at once. At the top level a tag comes back only after the
       dropped event's status write, far later, and no top-level case has
       shown it. The fault is not new with the push registers (the tree
       before them fails the same way).
   * - No DMA test drops an event while its complete slot is queued or sent
     - A planted fault that lets a drop free complete slots passed all 37
       earlier DMA unit tests, with every checker bound. The DMA checker's
       assertion that a queued slot stays allocated does fire on a slot
       freed while queued, but no stimulus puts a drop there. The new
       ``dma_drop_sweep_*`` drops fall up to 6 cycles after the last output
       and were not run against that fault.
   * - DMA progress under a full staging pool
     - A write waits only for earlier events, so the oldest open event is
       never held, but it still needs free staging slots to deliver its
       outputs, as the compounding read does. The engine's event order
       should keep later events from filling staging ahead of it. Nothing
       proves this.
   * - RTB phantoms follow model 3 and use short zones (``make
       phantom-rtb``)
     - The echoes of the RTB phantoms sit at model 3's own round-trip
       delays, as the other phantoms follow their transmit models, so the
       -36 dB check measures interpolation and rounding, not how far model 3
       is from a physical focused wave. The lateral width check uses zones
       of 2 and 4 mm. With the recommended zone (7.2 mm in the linear
       phantom) the double-precision RTB image is only about 3 % narrower
       than one line per transmit, and the check would be marginal. The
       linear phantom scores 2,728 outputs, those with at least 32 channels
       and a non-zero transmit weight.
   * - Short phased RTB frames below 98 % on the small build (``make test``)
     - ``top_rtb_rate_short_phased_32x8_60_small`` and
       ``top_rtb_rate_short_phased_64x8_30_small`` fail on lane utilization,
       with every line word and status record bit-exact and no sample lost.
       The idle cycles are channel-memory refill waits, nearly all in the
       first tile: 51 to 82 per event at 32 x 8 (60 MSPS, 96.15 to
       97.57 %) and 153 and 154 at 64 x 8 (30 MSPS, 96.37 and 96.39 %).
       The rated phased frames wait 42 to 105 cycles in their first tile
       too, but over 1,024 outputs that leaves them at 99.0 to 99.4 %. The
       holds (1,240 and 800) follow the rule of "Start holds of the rated
       RTB frames" below. With a hold of 1,256 the 60 MSPS frame idles for
       no cycle, and with 864 (one tile later) neither does the 30 MSPS
       frame, so the rule leaves too little margin for phased sectors. The
       large build's short frames, phased at 60 MSPS and linear at 30 MSPS,
       pass.
   * - Start holds of the rated RTB frames
     - The start holds of ``top_rate_rtb_*`` were worked out once from the
       model 3 delays of the harness's frame geometry by a script that is
       not in the repository. A case whose geometry changes needs its hold
       worked out again. The hold of ``top_rtb_rate_short_16x160`` (504 at
       ``n0`` 420) was taken from the model's own delays (``dump = 1`` on a
       copy of the case): the largest delay in samples less the output
       index over pairs with weight, plus 64, rounded up to 8. The same rule
       gives that case's earlier hold of 792 at ``n0`` 700.
   * - RTB cover points by proxy
     - The cover point of a line write held behind an earlier event's write
       counts a write taken within 16 cycles of the response to an earlier
       write of its 2 KiB block, whether or not the write was held. It does
       not tell an earlier event's write from one of the same event, and on
       the small build 24 cases of ``make test`` reach it, most with writes
       of one event's own lines. ``top_rtb_write_after_write`` is the case
       written to reach it behind an earlier event's write. A zone edge strictly inside a block is
       not visible in the RTL and has no cover point (the reason is in
       ``cover_points.txt``). On the small build ``top_rtb_two_pass_30``
       runs its 16 lines in four passes, not two.
   * - Shortened RTB cases
     - The RTB cases of ``make test`` were shortened, mostly by moving the
       focus and the lines nearer the array (4 to 8 mm) and by one event
       fewer where the scenario allows. ``top_rtb_two_pass_30`` and
       ``top_rtb_spread_64x16`` now have one event, so neither moves the
       transmit axis off the centre of the lines. ``top_rtb_frame_overrun``
       lines no longer reach the 10 mm focus. The write hold of
       ``top_rtb_short_accumulate`` ends about 700 cycles after the second
       event's first tile.
   * - ``top_compound_inflight_large``: fewer reads right behind a write
     - The case asks for at least four line reads that follow the response
       of an overlapping write within 16 cycles, to show that it exercises
       the compounding read held behind an in-flight write. Since the DMA
       took per-event send queues, the large build shows one such read.
       Every line word and status record is still bit-exact, and the small
       build passes with seven. The reads are not released later. The send
       queues let the first event of the second set (a plain write on other
       blocks) write as soon as its slots complete, where release 1.0 queued
       its nine bursts behind the eleven accumulating bursts of the event
       before it. Its bursts now leave from cycle 29,917 instead of 31,645
       and are answered by 30,983, so when the next event allocates its
       slots (about cycle 31,012) no write of its bytes is outstanding, and
       its first four reads leave 3 to 6 cycles after allocation. Of the
       last event's reads only one still follows a response to the same
       bytes. The run ends 436 cycles earlier than on the release tree. The
       case keeps its count of four and stays a known failure, because it no
       longer reaches that many held reads on the large build.
       ``dma_prompt_release_*`` checks that a held read leaves at most two
       cycles after its response and a burst's address at most three, and
       ``top_rtb_short_accumulate`` shows three held reads on the large
       build, and ``top_compound_inflight_held`` reaches the scenario on both
       builds with 14 held reads (large) and 15 (small). It places short
       accumulating events (16 outputs) behind 128-output writes and
       accumulated writes of the same lines, each line in a 2 KiB block of
       its own. The rated accumulate case ``top_rate_32x32_60_accumulate``
       gives 99.21 % for each event on this tree.
   * - Abort sweep cases depend on their draw
     - ``top_edge_abort_status_sweep_*`` reach their scenario (a line write
       of the next event waiting on AW while the held response is out) only
       for some seeds. Seed 1 stopped reaching it on the small build when
       the drain weight added two cycles to every event's drain, and the
       cases now use seed 2, which reaches it on both builds.
   * - Burst term of the output rule measured on the DMA alone (design
       review W4)
     - ``envelope.rst`` states the burst term ``8 S / (L + S/16)``, and the
       ``dma_backlog_*`` cases show that events inside it keep a steady lag
       while events outside it fall behind by about the predicted amount.
       Each write slot was held about 8 cycles longer than the term
       assumes, so the measured growth is 6 to 13 % above the prediction,
       and lines just above the bound (275 to 278 outputs for 32 lines) can
       still fall behind by up to ``B`` cycles per event.
       ``dma_backlog_16x112_small`` and ``dma_backlog_sum_16x112_small``
       measure 136 cycles per event against 120, exactly at the limit of
       their tolerance of 16 cycles. The cases drive the DMA alone, with a
       slave that never stalls, RF lines that each fit in one segment, and
       units that after a wait catch up at one output per cycle (a rated
       case fails only when an output waits longer than one tile pass). IQ
       lines, decimation and lines across a 2 KiB boundary
       were not run, and no top-level case runs 32 lines near the bound
       (``top_rtb_rate_short_16x160`` shows no growing backlog at 16 lines of
       160 outputs). Like the byte rule, the term is not checked by the
       hardware.
   * - Directions longer than one after rounding (design review W2)
     - Directions are used as given, and a sine and cosine each rounded to
       nearest can give a length above one. At 15.79 degrees
       (``8917, 31532``) a plane-wave line from an element advances its
       delay by more than one sample per output, the step clamp acts, and
       the delay is 2 steps short from output 3,524 and 7 steps at 16,384.
       The focusing study's geometries do not meet such an angle. Validation
       refuses such a direction only in transmit model 3 events, so that
       models 0 to 2 keep the behaviour of release 1.0, and software must
       round the direction down.
   * - ``dma_full_rate_large`` at seed 2
     - With ``SEED=2`` new words of the DMA testbench wait 7 cycles for a
       bank queue on the large build, and the case fails its no-wait check.
       The release tree fails the same way, seeds 1 (the one ``make test``
       runs) and 3 to 6 pass on both builds, and the wait is on the path of
       new words into the staging banks, not on the sender.
   * - Unit port delays count from one flop
     - A unit laid out alone times its internal ports from the clock pin of
       the first of its flops by name (``syn/dwd_top.sdc``), so the skew
       between that flop and a port's real endpoint, about 20 to 50 ps in
       the units looked at, is still counted. The list of ports wired to the
       block's pins, which keep the ideal clock, is kept by hand.
       ``dwd_chmem`` is still laid out at 60 % utilization, a setting chosen
       against the hold buffers that the old constraint caused, and 40 % was
       not tried again.
   * - Abort sweep checks
     - ``top_edge_abort_status_sweep_*`` compare the whole record and the
       lines of the event whose status write they hold back. The lines of
       other aborted events are compared only in part, as in every abort
       case. The testbench checks that the two runs of a sweep case agree on
       every AXI output and ``irq`` until the abort, not on the APB answers.
       The six cases run their stimulus twice, and their twelve runs took
       86 s of processor time in a CI rehearsal of this tree. Whether the scenario arises depends
       on the draw: with the first seed chosen (318) no line write of the
       next event waited on AW while the held response was out on the large
       build of this tree, and the first run never ended. The cases use a
       watchdog of 150,000 cycles, so a draw that misses the scenario fails
       quickly. With seed 1 the release tree's status writer failed every
       point before the AWVALID cycle on the large build; seed 2, which the
       cases use now, was not run against that status writer.
   * - Coverage exclusions are checked at their ends
     - ``coverage_report.py`` fails when an excluded line no longer holds the
       text its rule gives, but for a range it compares only the first and
       last lines, so code added inside the excluded range of
       ``dwd_focus_mult.v`` would be left out of the figures without a
       complaint.
   * - The RTB study's exact reference takes the zone edges without the hold
       (``make run-rtb-study``)
     - ``focusing.rst`` defines the exact model 3 reference with ``Kin`` and
       ``Kfar`` held to the tile count, as the hardware holds them.
       ``rtb_study.py`` takes its exact edges without that hold. Every line
       of the study reaches its far branch, where the two agree, so the
       study's figures stand, but a line that ends before its zone is not
       scored against the reference as defined.
   * - Limits of the framing and window cases
     - A repeated group-0 beat inside the stored sample times cannot be
       tested at the top level, because the repeated beat carries data the
       model cannot know, and a case places at most one each of
       ``dup_beat``, ``drop_beat`` and ``swap_beat``. The FRAMING flag of an
       aborted event is not compared, only the counter. The asymmetric window
       cases reach the transmit window's entries up to about 240 but not the
       last one (j = 255) at the ports. The ramp cases fail on the old window
       position only at anchors where an element lies just beyond the left
       edge, so a change of pitch, minimum aperture, sound speed or line
       starts can take those anchors away.
